// Cover points of the compensator
module bvr_cov_compensator
  import bvr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cycle_start_i,
    input logic        x_valid_i,
    input logic        run_i,
    input logic        hold_i,
    // Internal to the compensator
    input gain_shift_t gain_shift_q,
    input gain_shift_t prev_shift_q,
    input logic        count_rise,
    input logic        active_bank_i,
    input logic        prev_bank_q
);

  // Gain shift changed between two updates
  c_gain_shift_raised : cover property (@(posedge clk_i) disable iff (!rst_ni)
    x_valid_i && run_i && !hold_i && gain_shift_q > prev_shift_q);
  c_gain_shift_lowered : cover property (@(posedge clk_i) disable iff (!rst_ni)
    x_valid_i && run_i && !hold_i && gain_shift_q < prev_shift_q);

  // Gain shift change on the update of a bank swap
  c_gain_shift_with_swap : cover property (@(posedge clk_i) disable iff (!rst_ni)
    x_valid_i && run_i && !hold_i && gain_shift_q != prev_shift_q && active_bank_i != prev_bank_q);

  // Shift loaded on a rising count between two cycle starts
  c_gain_shift_on_rise : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(count_rise && !hold_i && !cycle_start_i) && gain_shift_q != $past(gain_shift_q));

  // Shift loaded in a hold clock between two cycle starts
  c_gain_shift_in_hold : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(hold_i && !cycle_start_i) && gain_shift_q != $past(gain_shift_q));

  // Every shift in use at an update
`define BVR_COV_SHIFT(shift) \
  c_gain_shift_``shift : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    x_valid_i && run_i && gain_shift_q == gain_shift_t'(shift));

  `BVR_COV_SHIFT(0)
  `BVR_COV_SHIFT(1)
  `BVR_COV_SHIFT(2)
  `BVR_COV_SHIFT(3)

`undef BVR_COV_SHIFT

endmodule

bind bvr_compensator bvr_cov_compensator u_cov_compensator (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cycle_start_i(cycle_start_i),
    .x_valid_i    (x_valid_i),
    .run_i        (run_i),
    .hold_i       (hold_i),
    .gain_shift_q (gain_shift_q),
    .prev_shift_q (prev_shift_q),
    .count_rise   (count_rise),
    .active_bank_i(active_bank_i),
    .prev_bank_q  (prev_bank_q)
);
