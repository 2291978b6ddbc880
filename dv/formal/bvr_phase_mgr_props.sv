// Count and drop properties of the phase manager, bound into bvr_phase_mgr
module bvr_phase_mgr_props
  import bvr_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input phase_cfg_t                    cfg_i,
    input phase_count_t                  populated_i,
    input seq_state_e                    seq_state_i,
    input logic                          cycle_start_i,
    input logic                          set_all_i,
    input logic                          vid_rise_i,
    input phase_count_t                  active_count_o,
    input logic                          dropping_o,
    // Internal state for the induction lemmas
    input phase_count_t                  count_q,
    input timeout_t                      timeout_q,
    input logic         [IsenseSumW+1:0] predict_q,
    input logic                          demand_q
);

  `include "bvr_assert.svh"

  localparam timeout_t CyclesMax = '1;
  localparam int unsigned LevelW = IsenseSumW + PhaseCountW;

  typedef logic [LevelW-1:0] level_t;

  logic running;
  logic running_q;
  logic set_all_q;
  logic vid_rise_q;
  logic cycle_start_q;
  logic dropping_q;
  phase_count_t active_q;
  phase_count_t populated_q;
  timeout_t drop_cycles_q;
  logic drop_expiring;
  logic drop_expired_q;
  phase_count_t needed_count;
  phase_count_t add_target;
  phase_count_t add_target_q;
  logic add_wanted;
  logic add_wanted_q;
  logic demand_seen_q;

  assign running = seq_state_i == SEQ_ON && cfg_i.enable;
  assign drop_expiring = dropping_o && cycle_start_i &&
      9'(drop_cycles_q) + 9'd1 >= 9'(cfg_i.drop_timeout_cycles);

  // Count an add must reach, from the predicted total of this clock
  assign add_wanted = level_t'(predict_q) > level_t'(active_count_o) * level_t'(cfg_i.add_level);

  always_comb begin
    needed_count = phase_count_t'(NumPhases);
    for (int count = NumPhases - 1; count >= 1; count--) begin
      if (level_t'(predict_q) <= level_t'(count) * level_t'(cfg_i.add_level)) begin
        needed_count = phase_count_t'(count);
      end
    end
    add_target = (needed_count > active_count_o + 1'b1) ? needed_count : active_count_o + 1'b1;
    if (add_target > populated_i) add_target = populated_i;
  end

  // Cycle starts seen while dropping, not counting the one that began the drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      set_all_q <= 1'b0;
      vid_rise_q <= 1'b0;
      cycle_start_q <= 1'b0;
      dropping_q <= 1'b0;
      active_q <= '0;
      populated_q <= '0;
      drop_expired_q <= 1'b0;
      drop_cycles_q <= '0;
      add_target_q <= '0;
      add_wanted_q <= 1'b0;
      demand_seen_q <= 1'b0;
    end else begin
      running_q <= running;
      set_all_q <= set_all_i;
      vid_rise_q <= vid_rise_i;
      cycle_start_q <= cycle_start_i;
      dropping_q <= dropping_o;
      active_q <= active_count_o;
      populated_q <= populated_i;
      drop_expired_q <= drop_expiring;
      add_target_q <= add_target;
      add_wanted_q <= add_wanted;
      demand_seen_q <= demand_q;
      if (!dropping_o) begin
        drop_cycles_q <= '0;
      end else if (cycle_start_i && drop_cycles_q != CyclesMax) begin
        drop_cycles_q <= drop_cycles_q + timeout_t'(1);
      end
    end
  end

  // A move of the count by the add and drop rules, the set-all, the VID rise and the bound aside
  logic count_moved;
  logic count_added;
  logic count_dropped;

  assign count_moved = running && running_q && !set_all_q && !vid_rise_q && active_q <= populated_q &&
      active_count_o != active_q;
  assign count_added = count_moved && active_count_o > active_q;
  assign count_dropped = count_moved && active_count_o < active_q;

`ifdef FORMAL
  logic init_q = 1'b1;
  logic first_q = 1'b0;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    first_q <= init_q;
  end

  // The sequencer is OFF in the first clock after reset
  always_comb begin
    assume (rst_ni == !init_q);
    assume (populated_i >= phase_count_t'(1) && populated_i <= phase_count_t'(NumPhases));
    if (first_q) assume (seq_state_i == SEQ_OFF);
  end

  // Lemmas for induction
  always @(posedge clk_i) begin
    if (!init_q && !first_q) begin
      l_count_range : assert (count_q >= phase_count_t'(1) &&
                              (count_q <= populated_q || populated_i != populated_q || !running_q));
      l_timeout : assert (!dropping_o || timeout_q == drop_cycles_q);
      l_dropping : assert (!dropping_o || count_q > phase_count_t'(MinActivePhases));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q && !first_q) begin
      p_within_populated : assert ((active_count_o <= populated_i || populated_i != populated_q) &&
                                   active_count_o >= phase_count_t'(1));
      p_drop_count_at_cycle_start : assert (!count_dropped || cycle_start_q);
      p_add_wanted : assert (!count_added || add_wanted_q || demand_seen_q ||
                             cycle_start_q);
      p_drop_one : assert (!count_dropped || (dropping_q && active_count_o == active_q - 1'b1));
      p_add_target : assert (!count_added ||
                             active_count_o == (demand_seen_q ? populated_q : add_target_q));
      p_set_all : assert (!(set_all_q && active_count_o != populated_i && populated_i == populated_q));
      p_vid_rise : assert (!(vid_rise_q && (dropping_o ||
                             (active_count_o != populated_i && populated_i == populated_q))));
      p_drop_time_out : assert (!(drop_expired_q && dropping_o));
      p_drop_at_cycle_start : assert (!(dropping_o && !dropping_q) || cycle_start_q);
    end
  end
`else
  `BVR_ASSERT(p_within_populated, ##1 (active_count_o <= populated_i || $changed(populated_i)) &&
              active_count_o >= phase_count_t'(1))
  `BVR_ASSERT(p_drop_count_at_cycle_start, count_dropped |-> cycle_start_q)
  `BVR_ASSERT(p_add_wanted, count_added |-> add_wanted_q || demand_seen_q || cycle_start_q)
  `BVR_ASSERT(p_drop_one, count_dropped |-> dropping_q && active_count_o == active_q - 1'b1)
  `BVR_ASSERT(p_add_target, count_added |->
              active_count_o == (demand_seen_q ? populated_q : add_target_q))
  `BVR_ASSERT(p_set_all, set_all_i ##1 $stable(populated_i) |-> active_count_o == populated_i)
  `BVR_ASSERT(p_vid_rise, vid_rise_i |=> !dropping_o && ($changed(populated_i) ||
              active_count_o == populated_i))
  `BVR_ASSERT(p_drop_time_out, drop_expiring |=> !dropping_o)
  `BVR_ASSERT(p_drop_at_cycle_start, $rose(dropping_o) |-> $past(cycle_start_i))
`endif

endmodule

bind bvr_phase_mgr bvr_phase_mgr_props u_formal_props (.*);
