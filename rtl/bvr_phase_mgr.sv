// Phase manager. It filters the total current and, in ON, adds phases as
// soon as the total predicted from the latest samples and their rise passes
// the add level of the active phases (as many at once as that total needs),
// every populated phase when the duty command stands well above the
// feedforward duty, or at a cycle start when the count is below its floor.
// It starts a drop after the dwell when the phases that stay would carry
// less than the drop level each. A drop keeps the leaving phase active while
// the balance steers its current away, and removes it once a sample shows it
// near zero or the time-out runs out. STEP and a VID rise set every
// populated phase at once, and a fast mode or lockout holds the count and
// restarts the dwell.
module bvr_phase_mgr
  import bvr_pkg::*;
(
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_cfg_t    cfg_i,
    input  phase_count_t  populated_i,
    input  seq_state_e    seq_state_i,
    input  logic          cycle_start_i,
    input  logic          total_valid_i,
    input  isense_sum_t   total_i,
    input  phase_mask_t   isense_valid_i,
    input  isense_array_t isense_data_i,
    input  logic          set_all_i,
    input  logic          freeze_i,
    input  logic          vid_rise_i,
    input  logic          duty_valid_i,
    input  duty_t         duty_i,
    input  vref_t         vref_i,
    input  coef_t         kff_i,
    input  logic          fast_enable_i,
    output phase_count_t  active_count_o,
    output logic          dropping_o,
    output phase_status_t status_o
);

  `include "bvr_assert.svh"

  // Filter of the total, fixed shift of 4 with 8 fraction bits
  localparam int unsigned FilterFracW = 8;
  localparam int unsigned FilterShift = 4;
  localparam int unsigned FilterW = IsenseSumW + FilterFracW;
  localparam int unsigned FilterDiffW = FilterW + 1;
  localparam int unsigned LevelW = IsenseSumW + PhaseCountW;

  // Predicted total, latest codes plus their rise less 8 codes per phase
  localparam int unsigned RiseW = IsenseW + 2;
  localparam int unsigned RiseSumW = RiseW + 3;
  localparam int unsigned PredictW = IsenseSumW + 2;
  localparam int unsigned RiseNoise = 8;

  // Demand, short filter of u against the feedforward duty
  localparam int unsigned DutyFilterFracW = 8;
  localparam int unsigned DutyShift = 2;
  localparam int unsigned DutyFilterW = DutyW + DutyFilterFracW;
  localparam int unsigned DutyFilterDiffW = DutyFilterW + 1;
  localparam int unsigned FeedforwardW = VrefW + CoefW;
  localparam int unsigned DemandW = DutyW + 1;
  localparam int unsigned DemandLevel = 256;
  localparam int unsigned FallHoldW = 12;

  typedef logic [FilterW-1:0] filter_t;
  typedef logic signed [FilterDiffW-1:0] filter_diff_t;
  typedef logic [LevelW-1:0] level_t;
  typedef logic signed [RiseW-1:0] rise_t;
  typedef logic signed [RiseSumW-1:0] rise_sum_t;
  typedef logic [PredictW-1:0] predict_t;
  typedef logic [DutyFilterW-1:0] duty_filter_t;
  typedef logic signed [DutyFilterDiffW-1:0] duty_filter_diff_t;
  typedef logic [FeedforwardW-1:0] feedforward_t;
  typedef logic signed [DemandW-1:0] demand_t;
  typedef logic [FallHoldW-1:0] fall_hold_t;

  filter_t filter_q, filter_d;
  isense_array_t latest_q, latest_d;
  rise_t [NumPhases-1:0] rise_q, rise_d;
  isense_sum_t latest_sum_q, latest_sum_d;
  rise_sum_t rise_sum_q, rise_sum_d;
  predict_t predict_q, predict_d;
  duty_filter_t duty_filter_q, duty_filter_d;
  duty_t duty_mean_q;
  duty_t feedforward_q, feedforward_d;
  vref_t vref_q;
  fall_hold_t fall_hold_q, fall_hold_d;
  logic reference_fell;
  logic demand_allowed_q, demand_allowed_d;
  logic demand_q, demand_d;
  phase_count_t count_q, count_d;
  logic dropping_q, dropping_d;
  dwell_t dwell_q, dwell_d;
  timeout_t timeout_q, timeout_d;
  logic zero_seen_q, zero_seen_d;

  filter_diff_t filter_diff;
  level_t current;
  level_t add_level;
  level_t drop_level;
  duty_filter_diff_t duty_filter_diff;
  feedforward_t feedforward_product;
  demand_t demand;
  logic add_wanted;
  logic drop_wanted;
  logic dwell_passed;
  logic timed_out;
  logic leaving_zero;
  logic ready;
  logic running;
  logic dwell_restart;
  phase_idx_t leaving;
  phase_count_t floor_count;
  logic below_floor;
  logic at_floor;
  phase_count_t needed_count;
  phase_count_t raised_count;
  phase_count_t add_count;

  // Total current filter
  assign filter_diff = filter_diff_t'({total_i, {FilterFracW{1'b0}}}) -
      filter_diff_t'({1'b0, filter_q});
  assign filter_d = total_valid_i ?
      filter_t'(filter_diff_t'({1'b0, filter_q}) + (filter_diff >>> FilterShift)) : filter_q;

  // Duty command filter
  assign duty_filter_diff = duty_filter_diff_t'({duty_i, {DutyFilterFracW{1'b0}}}) -
      duty_filter_diff_t'({1'b0, duty_filter_q});
  assign duty_filter_d = duty_valid_i ?
      duty_filter_t'(duty_filter_diff_t'({1'b0, duty_filter_q}) + (duty_filter_diff >>> DutyShift)) :
      duty_filter_q;

  // Feedforward duty, then the demand a clock later
  assign feedforward_product = feedforward_t'(vref_i) * feedforward_t'(kff_i);
  assign feedforward_d = duty_t'(feedforward_product >> CoefW);
  assign demand = demand_t'({1'b0, duty_mean_q}) - demand_t'({1'b0, feedforward_q});
  assign demand_d = demand_allowed_q && (demand > demand_t'(DemandLevel));

  // A fall of the reference drives the inductors negative, and the loop's recovery from it
  // asks for a steep rise that no load needs, so the demand waits until that is over.
  assign reference_fell = vref_i < vref_q;
  assign fall_hold_d = reference_fell ? '1 : (fall_hold_q != '0) ? fall_hold_q - 1'b1 : fall_hold_q;
  assign demand_allowed_d = fast_enable_i && !reference_fell && (fall_hold_q == '0);

  // Latest code and rise per active phase
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      latest_d[k] = latest_q[k];
      rise_d[k]   = rise_q[k];
      if (isense_valid_i[k]) begin
        latest_d[k] = isense_data_i[k];
        rise_d[k]   = rise_t'({2'b00, isense_data_i[k]}) - rise_t'({2'b00, latest_q[k]});
      end
      if (!running || phase_count_t'(k) >= count_q) begin
        latest_d[k] = '0;
        rise_d[k]   = '0;
      end
    end
  end

  // Sums over the active phases, then the prediction a clock later
  always_comb begin
    latest_sum_d = '0;
    rise_sum_d   = '0;
    for (int k = 0; k < NumPhases; k++) begin
      if (phase_count_t'(k) < count_q) begin
        latest_sum_d = latest_sum_d + isense_sum_t'(latest_q[k]);
        rise_sum_d   = rise_sum_d + rise_sum_t'(rise_q[k]) - rise_sum_t'(RiseNoise);
      end
    end
  end

  assign predict_d = predict_t'(latest_sum_q) +
      (rise_sum_q[RiseSumW-1] ? '0 : (predict_t'(rise_sum_q) << 1));

  // A minimum above the populated count acts as the populated count
  assign floor_count = (cfg_i.min_active < populated_i) ? cfg_i.min_active : populated_i;
  assign below_floor = count_q < floor_count;
  assign at_floor = count_q <= floor_count;

  // Levels for the present count
  assign current = level_t'(filter_q >> FilterFracW);
  assign add_level = level_t'(count_q) * level_t'(cfg_i.add_level);
  assign drop_level = (level_t'(count_q) - level_t'(1)) * level_t'(cfg_i.drop_level);
  // Adds use the prediction, because the filter lags a fast ramp by tens of amperes
  assign add_wanted = level_t'(predict_q) > add_level;
  assign drop_wanted = !at_floor && (current < drop_level);

  // Smallest count that carries the predicted total at the add level or less.
  // The levels only rise with the count, so counting the ones exceeded is enough.
  always_comb begin
    needed_count = phase_count_t'(1);
    for (int unsigned count = 1; count < NumPhases; count++) begin
      if (level_t'(predict_q) > level_t'(count) * level_t'(cfg_i.add_level)) begin
        needed_count = phase_count_t'(count + 1);
      end
    end
  end

  assign raised_count = (needed_count > count_q + 1'b1) ? needed_count : count_q + 1'b1;
  assign add_count = (raised_count < populated_i) ? raised_count : populated_i;

  // Dwell and time-out count this cycle start too
  assign dwell_passed = (17'(dwell_q) + 17'd1) >= 17'(cfg_i.dwell_cycles);
  assign timed_out = (9'(timeout_q) + 9'd1) >= 9'(cfg_i.drop_timeout_cycles);

  // Leaving phase sample
  assign leaving = phase_idx_t'(count_q - 1'b1);
  // A code of 0 can hide a negative current, so it does not end a drop
  assign leaving_zero = dropping_q && isense_valid_i[leaving] &&
      (isense_data_i[leaving] != '0) && (isense_data_i[leaving] < cfg_i.zero_level);
  assign ready = zero_seen_q || timed_out;

  assign running = (seq_state_i == SEQ_ON) && cfg_i.enable;

  // Count rules, first match wins
  always_comb begin
    count_d = count_q;
    dropping_d = dropping_q;
    dwell_d = (cycle_start_i && dwell_q != '1) ? dwell_q + 1'b1 : dwell_q;
    timeout_d = timeout_q;
    zero_seen_d = zero_seen_q || leaving_zero;
    dwell_restart = 1'b0;

    if (set_all_i || vid_rise_i || !running || count_q > populated_i) begin
      count_d = populated_i;
      dropping_d = 1'b0;
      dwell_restart = 1'b1;
    end else if (freeze_i) begin
      dropping_d = 1'b0;
      dwell_restart = 1'b1;
    end else if (dropping_q && (add_wanted || demand_q || (cycle_start_i && at_floor))) begin
      dropping_d = 1'b0;
      dwell_restart = 1'b1;
    end else if (!dropping_q && (add_wanted || demand_q || (cycle_start_i && below_floor)) &&
                 count_q < populated_i) begin
      count_d = demand_q ? populated_i : add_count;
      dwell_restart = 1'b1;
    end else if (cycle_start_i && dropping_q && ready) begin
      count_d = count_q - 1'b1;
      dropping_d = 1'b0;
      dwell_restart = 1'b1;
    end else if (cycle_start_i && !dropping_q && drop_wanted && dwell_passed) begin
      dropping_d  = 1'b1;
      timeout_d   = '0;
      zero_seen_d = 1'b0;
    end else if (cycle_start_i && dropping_q && timeout_q != '1) begin
      timeout_d = timeout_q + 1'b1;
    end

    if (dwell_restart) dwell_d = '0;
    if (!dropping_d) zero_seen_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
      latest_q <= '0;
      rise_q <= '0;
      latest_sum_q <= '0;
      rise_sum_q <= '0;
      predict_q <= '0;
      duty_filter_q <= '0;
      duty_mean_q <= '0;
      feedforward_q <= '0;
      vref_q <= '0;
      fall_hold_q <= '0;
      demand_allowed_q <= 1'b0;
      demand_q <= 1'b0;
      count_q <= CfgDefault.dpwm.populated;
      dropping_q <= 1'b0;
      dwell_q <= '0;
      timeout_q <= '0;
      zero_seen_q <= 1'b0;
    end else begin
      filter_q <= filter_d;
      latest_q <= latest_d;
      rise_q <= rise_d;
      latest_sum_q <= latest_sum_d;
      rise_sum_q <= rise_sum_d;
      predict_q <= predict_d;
      duty_filter_q <= duty_filter_d;
      duty_mean_q <= duty_t'(duty_filter_q >> DutyFilterFracW);
      feedforward_q <= feedforward_d;
      vref_q <= vref_i;
      fall_hold_q <= fall_hold_d;
      demand_allowed_q <= demand_allowed_d;
      demand_q <= demand_d;
      count_q <= count_d;
      dropping_q <= dropping_d;
      dwell_q <= dwell_d;
      timeout_q <= timeout_d;
      zero_seen_q <= zero_seen_d;
    end
  end

  // Outside ON the DPWM sees the populated count in the same clock, as in a build without us
  assign active_count_o = running ? count_q : populated_i;
  assign dropping_o = dropping_q;
  assign status_o = '{active: active_count_o, dropping: dropping_q};

  `BVR_ASSERT(a_count_bounded, count_q <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_dropping_above_minimum, dropping_q |-> count_q > phase_count_t'(MinActivePhases))
  `BVR_ASSERT(a_drop_above_floor,
              cycle_start_i && !dropping_q && dropping_d |-> count_q > floor_count)
  `BVR_ASSERT(
      a_one_drop,
      (count_d >= count_q) || set_all_i || vid_rise_i || !running || (count_q > populated_i) || (count_d == count_q - 1'b1))
  `BVR_ASSERT(a_add_within_populated, (count_d > count_q) |-> count_d <= populated_i)
  `BVR_ASSERT(
      a_drops_at_cycle_start,
      (count_d < count_q) |-> cycle_start_i || set_all_i || vid_rise_i || !running || (count_q > populated_i))
  // Filter and counters saturate, never wrap
  `BVR_ASSERT(a_filter_in_range, filter_q <= filter_t'({{IsenseSumW{1'b1}}, {FilterFracW{1'b0}}}))
  `BVR_ASSERT(a_duty_filter_in_range,
              duty_filter_q <= duty_filter_t'({{DutyW{1'b1}}, {DutyFilterFracW{1'b0}}}))
  `BVR_ASSERT(a_dwell_saturates, !dwell_restart |-> dwell_d >= dwell_q)
  `BVR_ASSERT(a_timeout_saturates, dropping_q && dropping_d |-> timeout_d >= timeout_q)
  `BVR_ASSERT(a_demand_adds_all, (count_d > count_q) && demand_q |-> count_d == populated_i)
  `BVR_ASSERT(a_demand_held_after_fall, reference_fell |=> !demand_allowed_q && fall_hold_q == '1)
  `BVR_ASSERT(a_set_all, set_all_i |=> count_q == $past(populated_i))
  `BVR_ASSERT(a_vid_rise, vid_rise_i |=> count_q == $past(populated_i) && !dropping_q)
  `BVR_ASSERT_KNOWN(a_count_known, {active_count_o, dropping_o})
  `BVR_ASSERT_KNOWN(a_controls_known, {set_all_i, vid_rise_i, freeze_i, cycle_start_i,
                                       total_valid_i, duty_valid_i})

endmodule
