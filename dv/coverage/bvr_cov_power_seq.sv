// Cover points of the power sequencer
module bvr_cov_power_seq
  import bvr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input ref_status_t ref_status_i,
    input logic        switching_o,
    input logic        ov_arm_o,
    input seq_status_t status_o
);

  seq_state_e state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= SEQ_OFF;
    else state_q <= status_o.state;
  end

  // State transitions
  c_off_to_soft_start : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_OFF && status_o.state == SEQ_SOFT_START);
  c_soft_start_to_on : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_START && status_o.state == SEQ_ON);
  c_soft_start_to_off : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_START && status_o.state == SEQ_OFF);
  c_soft_start_to_soft_stop : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_START && status_o.state == SEQ_SOFT_STOP);
  c_on_to_soft_stop : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_ON && status_o.state == SEQ_SOFT_STOP);
  c_soft_stop_to_off : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_STOP && status_o.state == SEQ_OFF);
  c_soft_stop_to_soft_start : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_STOP && status_o.state == SEQ_SOFT_START);
  c_fault_from_soft_start : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_START && status_o.state == SEQ_FAULT);
  c_fault_from_on : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_ON && status_o.state == SEQ_FAULT);
  c_fault_from_soft_stop : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_SOFT_STOP && status_o.state == SEQ_FAULT);
  c_fault_to_off : cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_FAULT && status_o.state == SEQ_OFF);

  // Switch-on and arming
  c_switch_on_below_target : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(switching_o) && switching_o && !ref_status_i.at_target);
  c_switch_on_at_target : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(switching_o) && switching_o && ref_status_i.at_target);
  c_ov_armed_before_switching : cover property (@(posedge clk_i) disable iff (!rst_ni)
    ov_arm_o && !switching_o && status_o.state == SEQ_SOFT_START);

endmodule

bind bvr_power_seq bvr_cov_power_seq u_cov_power_seq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ref_status_i(ref_status_i),
    .switching_o (switching_o),
    .ov_arm_o    (ov_arm_o),
    .status_o    (status_o)
);
