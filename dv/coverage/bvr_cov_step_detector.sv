// Cover points of the load-step detector
module bvr_cov_step_detector
  import bvr_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input detect_cfg_t    cfg_i,
    input logic           sample_valid_o,
    input detect_sample_t sample_o,
    input detect_status_t status_o
);

  localparam confirm_t ConfirmMin = '0;
  localparam confirm_t ConfirmMax = '1;

  logic step_event;
  logic release_event;

  assign step_event = sample_valid_o && sample_o.step_event;
  assign release_event = sample_valid_o && sample_o.release_event;

  // Confirmation count at its limits
  c_step_confirm_min : cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_event && cfg_i.confirm == ConfirmMin);
  c_step_confirm_max : cover property (@(posedge clk_i) disable iff (!rst_ni)
    step_event && cfg_i.confirm == ConfirmMax);
  c_release_confirm_min : cover property (@(posedge clk_i) disable iff (!rst_ni)
    release_event && cfg_i.confirm == ConfirmMin);
  c_release_confirm_max : cover property (@(posedge clk_i) disable iff (!rst_ni)
    release_event && cfg_i.confirm == ConfirmMax);

  // Returns, relock and fill restart
  c_step_return : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && sample_o.step_return);
  c_release_return : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && sample_o.release_return);
  c_relock : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_o && sample_o.relock);
  c_fill_restart : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(status_o.filled) && !status_o.filled);

endmodule

bind bvr_step_detector bvr_cov_step_detector u_cov_step_detector (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .sample_valid_o(sample_valid_o),
    .sample_o      (sample_o),
    .status_o      (status_o)
);
