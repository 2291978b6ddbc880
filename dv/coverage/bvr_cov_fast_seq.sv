// Cover points of the fast-response sequencer
module bvr_cov_fast_seq
  import bvr_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input fast_cfg_t      cfg_i,
    input logic           armed_i,
    input logic           sample_valid_i,
    input detect_sample_t sample_i,
    input fast_mode_e     mode_o,
    input fast_status_t   status_o,
    // Internal to the sequencer
    input logic           follow_q,
    input logic           enter_follow
);

  // Clocks spent in STEP, as the sequencer counts them for its maximum
  long_clocks_t step_clocks_q;
  fast_mode_e mode_q;
  logic active_q;
  logic active;
  logic step_return;
  logic at_maximum;
  logic left_step;
  logic follow_entry_q;
  logic follow_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_clocks_q <= '0;
      mode_q <= MODE_LINEAR;
      active_q <= 1'b0;
      follow_entry_q <= 1'b0;
      follow_step_q <= 1'b0;
    end else begin
      if (mode_o != MODE_STEP) step_clocks_q <= '0;
      else if (step_clocks_q != '1) step_clocks_q <= step_clocks_q + 1'b1;
      mode_q <= mode_o;
      active_q <= active;
      follow_entry_q <= enter_follow && active;
      if (mode_o == MODE_STEP && mode_q != MODE_STEP) follow_step_q <= follow_entry_q;
    end
  end

  assign active = armed_i && cfg_i.enable;
  assign step_return = sample_valid_i && sample_i.step_return;
  assign at_maximum = 17'(step_clocks_q) + 17'd1 >= 17'(cfg_i.step_max_clocks);
  assign left_step = mode_o == MODE_LINEAR && mode_q == MODE_STEP && active_q;

  // Transitions
  c_linear_to_step : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o) == MODE_LINEAR && mode_o == MODE_STEP);
  c_linear_to_release : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o) == MODE_LINEAR && mode_o == MODE_RELEASE);
  c_step_to_linear : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o) == MODE_STEP && mode_o == MODE_LINEAR);
  c_release_to_linear : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o) == MODE_RELEASE && mode_o == MODE_LINEAR);
  c_release_relock : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o) == MODE_RELEASE && mode_o == MODE_STEP);
  c_disarmed_in_fast_mode : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(mode_o != MODE_LINEAR && !active) && mode_o == MODE_LINEAR);

  // STEP exit reasons
  c_step_exit_derivative : cover property (@(posedge clk_i) disable iff (!rst_ni)
    left_step && $past(step_return));
  c_step_exit_maximum : cover property (@(posedge clk_i) disable iff (!rst_ni)
    left_step && $past(!step_return && at_maximum));
  c_step_exit_sized : cover property (@(posedge clk_i) disable iff (!rst_ni)
    left_step && $past(!step_return && !at_maximum));

  // Lockouts
  c_lockout_after_step : cover property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.lockout && !$past(status_o.lockout) && $past(mode_o) == MODE_STEP);
  c_lockout_after_release : cover property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.lockout && !$past(status_o.lockout) && $past(mode_o) == MODE_RELEASE);
  c_lockout_expired : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(status_o.lockout && active) && !status_o.lockout && mode_o == MODE_LINEAR);
  c_step_held_by_lockout : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(status_o.lockout && sample_valid_i && sample_i.step_event && active)
      && mode_o == MODE_LINEAR);
  c_relock_in_lockout : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(status_o.lockout && sample_valid_i && sample_i.relock && !sample_i.step_event)
      && mode_o == MODE_STEP);

  // Follow-on STEP after a sized exit
  c_follow_armed : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(follow_q) && follow_q);
  c_follow_on_step : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(enter_follow && active) && mode_o == MODE_STEP);
  c_follow_chained : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(follow_q) && follow_q && follow_step_q);
  c_follow_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(follow_q && active && !enter_follow) && !follow_q);
  c_follow_disarmed : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(follow_q && !active) && !follow_q);

endmodule

bind bvr_fast_seq bvr_cov_fast_seq u_cov_fast_seq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .armed_i       (armed_i),
    .sample_valid_i(sample_valid_i),
    .sample_i      (sample_i),
    .mode_o        (mode_o),
    .status_o      (status_o),
    .follow_q      (follow_q),
    .enter_follow  (enter_follow)
);
