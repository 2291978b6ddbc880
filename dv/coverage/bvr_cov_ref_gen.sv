// Cover points of the reference generator
module bvr_cov_ref_gen
  import bvr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input ref_cmd_e    cmd_i,
    input ref_status_t status_o,
    input logic        vid_rise_o
);

  // Each goal reached
  c_soft_start_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(status_o.at_target) && status_o.at_target && cmd_i == REF_SOFT_START);
  c_track_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(status_o.at_target) && status_o.at_target && cmd_i == REF_TRACK);
  c_soft_stop_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(status_o.vref) != '0 && status_o.vref == '0 && cmd_i == REF_SOFT_STOP);
  c_hold : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_i == REF_HOLD && status_o.moving == 1'b0);
  c_vid_out_of_range : cover property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.vid_range_error);

  // VID rise, and each way it ends
  c_vid_rise : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(vid_rise_o));
  c_vid_rise_reached : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(vid_rise_o) && $past(cmd_i == REF_TRACK) && status_o.at_target);
  c_vid_rise_overtaken : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(vid_rise_o) && $past(cmd_i == REF_TRACK) && !status_o.at_target);
  c_vid_rise_command : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(vid_rise_o) && $past(cmd_i != REF_TRACK && cmd_i != REF_SOFT_START));
  c_vid_rise_into_on : cover property (@(posedge clk_i) disable iff (!rst_ni)
    vid_rise_o && $past(cmd_i == REF_SOFT_START) && cmd_i == REF_TRACK);

endmodule

bind bvr_ref_gen bvr_cov_ref_gen u_cov_ref_gen (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .cmd_i   (cmd_i),
    .status_o(status_o),
    .vid_rise_o(vid_rise_o)
);
