// Cover points of one DPWM channel
module bvr_cov_dpwm_channel
  import bvr_pkg::*;
#(
    parameter int unsigned LengthW = CarrierW + 1,
    parameter int unsigned DitherW = DutyFracW
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input count_t                  ton_min_i,
    input logic                    dither_en_i,
    input fast_mode_e              mode_i,
    input logic                    switching_i,
    input logic                    fault_i,
    input logic                    pwm_o,
    input logic                    pwm_oe_o,
    // Internal to the channel
    input logic                    cycle_end,
    input logic      [LengthW-1:0] count_raw_q,
    input logic      [LengthW-1:0] limit_q,
    input logic      [DitherW-1:0] dither_cycle_q
);

  // Clamp branches of the on-count
  c_on_zero : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_end && count_raw_q == '0);
  c_ton_min_clamp : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_end && count_raw_q != '0 && count_raw_q < LengthW'(ton_min_i));
  c_toff_min_clamp : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_end && count_raw_q >= LengthW'(ton_min_i) && count_raw_q > limit_q);
  c_unclamped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_end && count_raw_q >= LengthW'(ton_min_i) && count_raw_q <= limit_q
      && count_raw_q != '0);

  // Every dither position in use, summed over the channels
`define BVR_COV_POSITION(position) \
  c_dither_``position : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    cycle_end && dither_en_i && switching_i && dither_cycle_q == DitherW'(position));

  `BVR_COV_POSITION(0)
  `BVR_COV_POSITION(1)
  `BVR_COV_POSITION(2)
  `BVR_COV_POSITION(3)
  `BVR_COV_POSITION(4)
  `BVR_COV_POSITION(5)
  `BVR_COV_POSITION(6)
  `BVR_COV_POSITION(7)
  `BVR_COV_POSITION(8)
  `BVR_COV_POSITION(9)
  `BVR_COV_POSITION(10)
  `BVR_COV_POSITION(11)
  `BVR_COV_POSITION(12)
  `BVR_COV_POSITION(13)
  `BVR_COV_POSITION(14)
  `BVR_COV_POSITION(15)

`undef BVR_COV_POSITION

  // Fast mode and fault against the pin
  c_step_on_high_pin : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_i) == MODE_LINEAR && mode_i == MODE_STEP && pwm_oe_o && pwm_o);
  c_step_on_low_pin : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_i) == MODE_LINEAR && mode_i == MODE_STEP && pwm_oe_o && !pwm_o);
  c_fault_on_high_pin : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fault_i && !$past(fault_i) && pwm_oe_o && pwm_o);

endmodule

bind bvr_dpwm_channel bvr_cov_dpwm_channel #(
    .LengthW(LengthW),
    .DitherW(DitherW)
) u_cov_dpwm_channel (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ton_min_i     (ton_min_i),
    .dither_en_i   (dither_en_i),
    .mode_i        (mode_i),
    .switching_i   (switching_i),
    .fault_i       (fault_i),
    .pwm_o         (pwm_o),
    .pwm_oe_o      (pwm_oe_o),
    .cycle_end     (cycle_end),
    .count_raw_q   (count_raw_q),
    .limit_q       (limit_q),
    .dither_cycle_q(dither_cycle_q)
);
