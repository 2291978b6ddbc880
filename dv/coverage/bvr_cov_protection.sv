// Cover points of the protection unit
module bvr_cov_protection
  import bvr_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         clear_req_i,
    input logic         fault_o,
    input logic         hold_low_o,
    input prot_status_t status_o
);

  // Each cause latched, first and later
`define BVR_COV_CAUSE(cause) \
  c_latched_``cause : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    !$past(status_o.latched.cause) && status_o.latched.cause); \
  c_second_``cause : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    !$past(status_o.latched.cause) && status_o.latched.cause && $past(status_o.latched) != '0);

  `BVR_COV_CAUSE(oc_phase)
  `BVR_COV_CAUSE(oc_total)
  `BVR_COV_CAUSE(ov)
  `BVR_COV_CAUSE(uv)
  `BVR_COV_CAUSE(adc_lost)

`undef BVR_COV_CAUSE

  // Clear
  c_clear_granted : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(fault_o) && !fault_o);
  c_clear_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(status_o.clear_refused) && status_o.clear_refused);
  c_clear_while_clean : cover property (@(posedge clk_i) disable iff (!rst_ni)
    clear_req_i && !fault_o);

  // OV hold-low then tri-state
  c_hold_low : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(hold_low_o) && hold_low_o);
  c_hold_low_released : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(hold_low_o) && !hold_low_o && fault_o);

endmodule

bind bvr_protection bvr_cov_protection u_cov_protection (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_req_i(clear_req_i),
    .fault_o    (fault_o),
    .hold_low_o (hold_low_o),
    .status_o   (status_o)
);
