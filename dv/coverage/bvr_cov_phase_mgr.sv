// Cover points of the phase manager
module bvr_cov_phase_mgr
  import bvr_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input phase_cfg_t    cfg_i,
    input phase_count_t  populated_i,
    input seq_state_e    seq_state_i,
    input phase_mask_t   isense_valid_i,
    input isense_array_t isense_data_i,
    input logic          set_all_i,
    input logic          freeze_i,
    input logic          vid_rise_i,
    input logic          demand_q,
    input phase_count_t  active_count_o,
    input logic          dropping_o
);

  // Leaving phase seen near zero during the present drop. The sample of the clock that
  // ends a drop is not used by the manager, so the ending is judged by the flag before it.
  phase_idx_t leaving;
  logic leaving_zero;
  logic zero_seen_q;
  logic seen_before_q;
  logic dropping_q;
  phase_count_t count_q;
  logic running;
  logic running_q;
  logic set_all_q;
  logic vid_rise_q;
  logic after_rise_q;
  logic demand_seen_q;
  phase_count_t floor_count;
  logic added;
  logic drop_ended;

  assign leaving = phase_idx_t'(active_count_o - 1'b1);
  assign leaving_zero = dropping_o && isense_valid_i[leaving] && isense_data_i[leaving] != '0
      && isense_data_i[leaving] < cfg_i.zero_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_seen_q <= 1'b0;
      seen_before_q <= 1'b0;
      dropping_q <= 1'b0;
      count_q <= '0;
      running_q <= 1'b0;
      set_all_q <= 1'b0;
      vid_rise_q <= 1'b0;
      after_rise_q <= 1'b0;
      demand_seen_q <= 1'b0;
    end else begin
      zero_seen_q <= dropping_o && (zero_seen_q || leaving_zero);
      seen_before_q <= zero_seen_q;
      dropping_q <= dropping_o;
      count_q <= active_count_o;
      running_q <= running;
      set_all_q <= set_all_i;
      vid_rise_q <= vid_rise_i;
      after_rise_q <= vid_rise_i || (after_rise_q && !set_all_i && !dropping_o);
      demand_seen_q <= demand_q;
    end
  end

  // Adds of the manager itself, not the set-all of a STEP or a VID rise, nor the populated
  // count outside ON
  assign running = seq_state_i == SEQ_ON && cfg_i.enable;
  assign floor_count = cfg_i.min_active < populated_i ? cfg_i.min_active : populated_i;
  assign added = running && running_q && !set_all_q && !vid_rise_q && active_count_o > count_q;

  assign drop_ended = dropping_q && !dropping_o && active_count_o == count_q - 1'b1;

  // Steered drops
  c_drop_started : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(dropping_o) && dropping_o);
  c_drop_ended_by_zero : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop_ended && seen_before_q);
  c_drop_ended_by_timeout : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop_ended && !seen_before_q);
  c_drop_cancelled_by_add : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(dropping_o && !set_all_i && !vid_rise_i && !freeze_i) && !dropping_o
      && active_count_o == $past(active_count_o));
  c_drop_cancelled_by_fast_mode : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(dropping_o && (set_all_i || freeze_i)) && !dropping_o);

  // VID rise from a shed count, through a drop, and the first drop start after it
  c_vid_rise_from_shed : cover property (@(posedge clk_i) disable iff (!rst_ni)
    vid_rise_i && running && active_count_o < populated_i);
  c_drop_cancelled_by_vid_rise : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(dropping_o && vid_rise_i && !set_all_i) && !dropping_o);
  c_drop_after_vid_rise : cover property (@(posedge clk_i) disable iff (!rst_ni)
    after_rise_q && !dropping_q && dropping_o);

  // Adds of more than one phase, and adds up to the floor
  c_add_several : cover property (@(posedge clk_i) disable iff (!rst_ni)
    added && active_count_o > count_q + 1'b1);
  c_add_below_floor : cover property (@(posedge clk_i) disable iff (!rst_ni)
    added && count_q < floor_count);

  // Adds by the demand, from one phase and from a drop it cancelled
  c_add_by_demand_from_one : cover property (@(posedge clk_i) disable iff (!rst_ni)
    added && demand_seen_q && count_q == phase_count_t'(1));
  c_drop_cancelled_by_demand : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(dropping_o && demand_q && !set_all_i && !vid_rise_i && !freeze_i) && !dropping_o);

  // Every count, and every add and drop by one phase, one line per point so that each keeps
  // its own count
`define BVR_COV_COUNT(count) \
  c_count_``count : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    active_count_o == phase_count_t'(count));
`define BVR_COV_ADD(count) \
  c_add_from_``count : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    added && count_q == phase_count_t'(count) && active_count_o == phase_count_t'(count + 1));
`define BVR_COV_DROP(count) \
  c_drop_from_``count : cover property (@(posedge clk_i) disable iff (!rst_ni) \
    drop_ended && count_q == phase_count_t'(count));

  `BVR_COV_COUNT(1)
  `BVR_COV_COUNT(2)
  `BVR_COV_COUNT(3)
  `BVR_COV_COUNT(4)
  `BVR_COV_COUNT(5)
  `BVR_COV_COUNT(6)
  `BVR_COV_COUNT(7)
  `BVR_COV_COUNT(8)

  `BVR_COV_ADD(2)
  `BVR_COV_ADD(3)
  `BVR_COV_ADD(4)
  `BVR_COV_ADD(5)
  `BVR_COV_ADD(6)
  `BVR_COV_ADD(7)

  `BVR_COV_DROP(3)
  `BVR_COV_DROP(4)
  `BVR_COV_DROP(5)
  `BVR_COV_DROP(6)
  `BVR_COV_DROP(7)
  `BVR_COV_DROP(8)

`undef BVR_COV_COUNT
`undef BVR_COV_ADD
`undef BVR_COV_DROP

endmodule

bind bvr_phase_mgr bvr_cov_phase_mgr u_cov_phase_mgr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .populated_i   (populated_i),
    .seq_state_i   (seq_state_i),
    .isense_valid_i(isense_valid_i),
    .isense_data_i (isense_data_i),
    .set_all_i     (set_all_i),
    .freeze_i      (freeze_i),
    .vid_rise_i    (vid_rise_i),
    .demand_q      (demand_q),
    .active_count_o(active_count_o),
    .dropping_o    (dropping_o)
);
