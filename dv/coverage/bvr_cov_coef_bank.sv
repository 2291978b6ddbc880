// Cover points of the coefficient banks
module bvr_cov_coef_bank
  import bvr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        swap_req_i,
    input logic        coef_wr_valid_i,
    input coef_write_t coef_wr_i,
    input logic        coef_wr_done_o,
    input logic        coef_wr_refused_o,
    input logic        active_bank_o
);

  // Both banks active and a swap each way
  c_bank0_active : cover property (@(posedge clk_i) disable iff (!rst_ni) !active_bank_o);
  c_bank1_active : cover property (@(posedge clk_i) disable iff (!rst_ni) active_bank_o);
  c_swap_to_bank1 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(active_bank_o) && active_bank_o);
  c_swap_to_bank0 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(active_bank_o) && !active_bank_o);
  c_swap_pending : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(swap_req_i) && active_bank_o == $past(active_bank_o));

  // Coefficient writes
  c_write_inactive_bank : cover property (@(posedge clk_i) disable iff (!rst_ni)
    coef_wr_valid_i && coef_wr_i.bank != active_bank_o);
  c_write_done : cover property (@(posedge clk_i) disable iff (!rst_ni) coef_wr_done_o);
  c_write_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) coef_wr_refused_o);

endmodule

bind bvr_coef_bank bvr_cov_coef_bank u_cov_coef_bank (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .swap_req_i       (swap_req_i),
    .coef_wr_valid_i  (coef_wr_valid_i),
    .coef_wr_i        (coef_wr_i),
    .coef_wr_done_o   (coef_wr_done_o),
    .coef_wr_refused_o(coef_wr_refused_o),
    .active_bank_o    (active_bank_o)
);
