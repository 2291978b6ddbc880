// One phase of the multiphase DPWM.
// The phase counter follows the master carrier at the phase's offset and moves to a new offset
// through one transition cycle of 512 + delta counts. The on-count of each cycle is computed in
// a four-stage pipeline that starts four clocks ahead of the cycle start, and the pin follows
// p < n under the minimum on and off time guards, behind the fault, stop and fast-mode overrides.
// The channel counts its pin against its LINEAR wish in an on-time credit, which moves while a
// fast mode drives the pin, and pays the credit back through the on-counts of later pulses.
module bvr_dpwm_channel
  import bvr_pkg::*;
(
    input  logic       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  count_t     ton_min_i,
    input  count_t     toff_min_i,
    input  logic       dither_en_i,
    input  count_t     carrier_i,
    input  duty_t      duty_i,
    input  trim_t      trim_i,
    input  logic       active_i,
    input  count_t     offset_i,
    input  logic       populated_i,
    input  fast_mode_e mode_i,
    input  logic       switching_i,
    input  logic       fault_i,
    input  logic       hold_low_i,
    input  logic       credit_clear_i,
    input  logic       credit_remove_i,
    input  credit_t    credit_mean_i,
    output logic       pwm_o,
    output logic       pwm_oe_o,
    output logic       phase_start_o,
    output credit_t    credit_o,
    output logic       driving_o
);

  `include "bvr_assert.svh"

  localparam int unsigned LengthW = CarrierW + 1;
  localparam int unsigned LeadClocks = 4;
  localparam int unsigned DitherW = DutyFracW;

  typedef logic [LengthW-1:0] length_t;
  typedef logic signed [DutyW+1:0] level_sum_t;
  typedef logic signed [LengthW:0] adjusted_t;
  typedef logic signed [CreditW+1:0] credit_sum_t;

  localparam length_t NominalLength = length_t'(CarrierCounts);
  localparam length_t NominalLast = length_t'(CarrierCounts - 1);
  localparam length_t NominalDecide = length_t'(CarrierCounts - LeadClocks);
  localparam count_t GuardSaturated = '1;
  localparam level_sum_t LevelMax = level_sum_t'((1 << DutyW) - 1);
  localparam credit_t RepayMax = credit_t'(CreditRepayMax);
  localparam credit_sum_t CreditHigh = credit_sum_t'((1 << (CreditW - 1)) - 1);
  localparam credit_sum_t CreditLow = -credit_sum_t'(1 << (CreditW - 1));

  // Phase counter
  count_t track_position;
  count_t track_next;
  length_t position_q, position_d;
  length_t last_q, last_d;
  length_t decide_q, decide_d;
  count_t end_offset_q, end_offset_d, end_offset_now;
  logic idle;
  logic tracking;
  logic step_join_q, step_join_d;
  logic decide_point;
  logic cycle_end;
  logic cycle_begin;
  logic run;
  logic start_service;

  // Sampling point
  level_sum_t level_sum;
  logic serve_next_q, serve_next_d;
  count_t offset_next_q, offset_next_d;
  count_t delta_q, delta_d;
  duty_t level_q, level_d;

  // On-count pipeline
  logic [DitherW-1:0] dither_cycle_q, dither_cycle_d;
  logic [DitherW-1:0] dither_threshold;
  logic dither_add;
  length_t count_raw_q, count_raw_d;
  length_t length_next_q, length_next_d;
  length_t limit_q, limit_d;
  length_t last_next_q, last_next_d;
  length_t decide_next_q, decide_next_d;
  length_t on_count_q, on_count_d;
  length_t linear_count_q, linear_count_d;
  length_t linear_clamped;
  length_t repaid_clamped;
  adjusted_t count_adjusted_q, count_adjusted_d;

  // Pin
  logic in_service_q, in_service_d;
  logic pwm_q, pwm_d;
  logic oe_q, oe_d;
  count_t guard_q, guard_d;
  logic fast_pulse_q, fast_pulse_d;
  logic phase_start_q;
  logic pin_high;
  logic pin_low;
  logic want_high;
  logic fall_ok;
  logic rise_ok;
  logic step_override;
  logic release_override;

  // On-time credit
  logic credit_clear;
  logic driving_q, driving_d;
  logic wish_high_q;
  logic count_live_q;
  logic repay_live_q, repay_live_d;
  logic fast_count_q;
  logic pending_q, pending_d;
  credit_t repay_q, repay_d;
  adjusted_t booking_q, booking_d;
  logic signed [1:0] count_step;
  credit_sum_t credit_sum;
  credit_t credit_q, credit_d;

  assign run = switching_i && !fault_i;

  // A phase that is neither switching nor committed to its next cycle tracks the offset of the
  // current active count directly, so it can join at that offset without a transition cycle.
  // A phase that STEP pulled out of tracking keeps tracking until STEP ends, because the phase
  // manager may raise the active count a few clocks after STEP starts.
  assign idle = !in_service_q && !serve_next_q;
  assign tracking = idle || step_join_q;
  assign track_position = carrier_i - offset_i;
  assign track_next = carrier_i + count_t'(1) - offset_i;
  assign end_offset_now = tracking ? offset_i : end_offset_q;

  always_comb begin
    if (tracking) begin
      decide_point = track_position == count_t'(NominalDecide);
      cycle_end = track_position == count_t'(NominalLast);
      cycle_begin = track_position == '0;
    end else begin
      decide_point = position_q == decide_q;
      cycle_end = position_q == last_q;
      cycle_begin = position_q == '0;
    end
  end

  assign start_service = cycle_end && serve_next_q && run;

  always_comb begin
    position_d = position_q + length_t'(1);
    last_d = last_q;
    decide_d = decide_q;
    end_offset_d = end_offset_now;
    if (tracking) begin
      position_d = {1'b0, track_next};
      last_d = NominalLast;
      decide_d = NominalDecide;
    end
    if (cycle_end) begin
      position_d = '0;
      last_d = last_next_q;
      decide_d = decide_next_q;
      end_offset_d = offset_next_q;
    end
  end

  // Sampling point, four clocks before the cycle start
  assign level_sum = level_sum_t'(duty_i) + level_sum_t'(trim_i);

  always_comb begin
    serve_next_d = serve_next_q;
    offset_next_d = offset_next_q;
    delta_d = delta_q;
    level_d = level_q;
    repay_live_d = repay_live_q;
    repay_d = repay_q;
    if (decide_point) begin
      serve_next_d = active_i && run;
      repay_live_d = !pending_q;
      // The repayment is kept with the sign that it adds to the count
      if (credit_q > RepayMax) begin
        repay_d = -RepayMax;
      end else if (credit_q < -RepayMax) begin
        repay_d = RepayMax;
      end else begin
        repay_d = -credit_q;
      end
      offset_next_d = offset_i;
      delta_d = offset_i - end_offset_now;
      if (level_sum < 0) begin
        level_d = '0;
      end else if (level_sum > LevelMax) begin
        level_d = '1;
      end else begin
        level_d = duty_t'(level_sum);
      end
    end
    if (!run) begin
      serve_next_d = 1'b0;
    end
    if (credit_clear) begin
      repay_live_d = 1'b0;
    end
  end

  // Dither and length stage
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DitherW; bit_index++) begin
      dither_threshold[bit_index] = dither_cycle_q[DitherW-1-bit_index];
    end
    dither_add = dither_en_i && (level_q[DutyFracW-1:0] > dither_threshold);
    count_raw_d = length_t'(level_q[DutyW-1:DutyFracW]) + length_t'(dither_add);
    count_adjusted_d = adjusted_t'({1'b0, level_q[DutyW-1:DutyFracW]}) + adjusted_t'(repay_q) +
        adjusted_t'({1'b0, dither_add});
    length_next_d = NominalLength + {delta_q[CarrierW-1], delta_q};
  end

  // Limit stage
  always_comb begin
    limit_d = '0;
    if (length_next_q > length_t'(toff_min_i)) begin
      limit_d = length_next_q - length_t'(toff_min_i);
    end
    last_next_d   = length_next_q - length_t'(1);
    decide_next_d = length_next_q - length_t'(LeadClocks);
  end

  // Clamp stage, loaded into the on-count at the cycle start. The count without the repayment is
  // kept beside it, so the credit books exactly what the clamp let through.
  always_comb begin
    if (count_raw_q == '0) begin
      linear_clamped = '0;
    end else if (count_raw_q < length_t'(ton_min_i)) begin
      linear_clamped = length_t'(ton_min_i);
    end else if (count_raw_q > limit_q) begin
      linear_clamped = limit_q;
    end else begin
      linear_clamped = count_raw_q;
    end

    if (count_adjusted_q <= 0) begin
      repaid_clamped = '0;
    end else if (count_adjusted_q < adjusted_t'({1'b0, ton_min_i})) begin
      repaid_clamped = length_t'(ton_min_i);
    end else if (count_adjusted_q > adjusted_t'({1'b0, limit_q})) begin
      repaid_clamped = limit_q;
    end else begin
      repaid_clamped = length_t'(count_adjusted_q);
    end

    on_count_d = on_count_q;
    linear_count_d = linear_count_q;
    if (cycle_end) begin
      linear_count_d = linear_clamped;
      on_count_d = repay_live_q && !credit_clear ? repaid_clamped : linear_clamped;
    end
  end

  // The dither count moves at every cycle start of the counter, also while the phase is idle
  assign dither_cycle_d = cycle_begin ? dither_cycle_q + 1'b1 : dither_cycle_q;

  // Service state
  assign step_override = mode_i == MODE_STEP && populated_i;
  assign release_override = mode_i == MODE_RELEASE;

  always_comb begin
    step_join_d = step_join_q;
    if (!run || !step_override) begin
      step_join_d = 1'b0;
    end else if (idle) begin
      step_join_d = 1'b1;
    end
  end

  always_comb begin
    in_service_d = in_service_q;
    if (!run) begin
      in_service_d = 1'b0;
    end else if (step_override) begin
      in_service_d = 1'b1;
    end else if (cycle_end) begin
      in_service_d = serve_next_q;
    end
  end

  // Pin decision
  assign pin_high  = oe_q && pwm_q;
  assign pin_low   = oe_q && !pwm_q;
  assign want_high = position_q < on_count_q;
  assign fall_ok   = guard_q >= ton_min_i;
  assign rise_ok   = guard_q >= toff_min_i;

  always_comb begin
    oe_d  = oe_q;
    pwm_d = pwm_q;
    if (fault_i) begin
      // The OV hold also drives phases that were tri-stated, to pull the output down
      if (!pin_high || fall_ok) begin
        oe_d  = populated_i && hold_low_i;
        pwm_d = 1'b0;
      end
    end else if (!switching_i) begin
      if (!pin_high || fall_ok) begin
        oe_d  = 1'b0;
        pwm_d = 1'b0;
      end
    end else if (step_override) begin
      oe_d  = 1'b1;
      pwm_d = 1'b1;
    end else if (release_override) begin
      pwm_d = 1'b0;
    end else if (!in_service_q) begin
      if (!pin_high || fall_ok || fast_pulse_q) begin
        oe_d  = 1'b0;
        pwm_d = 1'b0;
      end
    end else if (pin_high) begin
      // A pulse that STEP raised ends at once outside its on-window
      if (!want_high && (fall_ok || fast_pulse_q)) begin
        pwm_d = 1'b0;
      end
    end else if (pin_low) begin
      if (want_high && rise_ok) begin
        pwm_d = 1'b1;
      end
    end else begin
      oe_d  = 1'b1;
      pwm_d = want_high;
    end
  end

  // Only a pulse that STEP raised is exempt from the on-time guard. A LINEAR pulse that STEP
  // holds high keeps its guard, counted from its own rise.
  assign fast_pulse_d = oe_d && pwm_d && (pin_high ? fast_pulse_q : step_override);

  // Clocks at the present level, saturated, and saturated while tri-stated
  always_comb begin
    guard_d = guard_q;
    if (!oe_d) begin
      guard_d = GuardSaturated;
    end else if (pwm_d != pwm_q) begin
      guard_d = count_t'(1);
    end else if (guard_q != GuardSaturated) begin
      guard_d = guard_q + count_t'(1);
    end
  end

  // On-time credit
  assign credit_clear = !run || credit_clear_i || !active_i;

  always_comb begin
    driving_d = driving_q;
    if (!run) begin
      driving_d = 1'b0;
    end else if (cycle_end) begin
      driving_d = serve_next_q;
    end
  end

  assign booking_d = cycle_begin && !credit_clear ?
      adjusted_t'({1'b0, on_count_q}) - adjusted_t'({1'b0, linear_count_q}) : '0;

  // The pin of this clock is counted against the wish of the last one, both from flops
  always_comb begin
    count_step = '0;
    if (count_live_q && pwm_q && !wish_high_q) begin
      count_step = 2'sd1;
    end else if (count_live_q && !pwm_q && wish_high_q) begin
      count_step = -2'sd1;
    end
  end

  assign credit_sum = credit_sum_t'(credit_q) + credit_sum_t'(booking_q) +
      credit_sum_t'(count_step) - (credit_remove_i ? credit_sum_t'(credit_mean_i) : '0);

  always_comb begin
    if (credit_clear) begin
      credit_d = '0;
    end else if (credit_sum > CreditHigh) begin
      credit_d = credit_t'(CreditHigh);
    end else if (credit_sum < CreditLow) begin
      credit_d = credit_t'(CreditLow);
    end else begin
      credit_d = credit_t'(credit_sum);
    end
  end

  // A credit that holds counts of a fast mode is not repaid until that mode's mean is taken out
  always_comb begin
    pending_d = pending_q;
    if (credit_remove_i) pending_d = 1'b0;
    if (count_step != '0 && fast_count_q) pending_d = 1'b1;
    if (credit_clear) pending_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      driving_q <= 1'b0;
      wish_high_q <= 1'b0;
      count_live_q <= 1'b0;
      repay_live_q <= 1'b0;
      fast_count_q <= 1'b0;
      pending_q <= 1'b0;
      repay_q <= '0;
      count_adjusted_q <= '0;
      linear_count_q <= '0;
      booking_q <= '0;
      credit_q <= '0;
    end else begin
      driving_q <= driving_d;
      wish_high_q <= driving_q && want_high;
      count_live_q <= driving_q && !credit_clear;
      repay_live_q <= repay_live_d;
      fast_count_q <= mode_i != MODE_LINEAR;
      pending_q <= pending_d;
      repay_q <= repay_d;
      count_adjusted_q <= count_adjusted_d;
      linear_count_q <= linear_count_d;
      booking_q <= booking_d;
      credit_q <= credit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      last_q <= NominalLast;
      decide_q <= NominalDecide;
      end_offset_q <= '0;
      serve_next_q <= 1'b0;
      offset_next_q <= '0;
      delta_q <= '0;
      level_q <= '0;
      dither_cycle_q <= '0;
      count_raw_q <= '0;
      length_next_q <= NominalLength;
      limit_q <= '0;
      last_next_q <= NominalLast;
      decide_next_q <= NominalDecide;
      on_count_q <= '0;
      in_service_q <= 1'b0;
      step_join_q <= 1'b0;
      pwm_q <= 1'b0;
      oe_q <= 1'b0;
      guard_q <= GuardSaturated;
      fast_pulse_q <= 1'b0;
      phase_start_q <= 1'b0;
    end else begin
      position_q <= position_d;
      last_q <= last_d;
      decide_q <= decide_d;
      end_offset_q <= end_offset_d;
      serve_next_q <= serve_next_d;
      offset_next_q <= offset_next_d;
      delta_q <= delta_d;
      level_q <= level_d;
      dither_cycle_q <= dither_cycle_d;
      count_raw_q <= count_raw_d;
      length_next_q <= length_next_d;
      limit_q <= limit_d;
      last_next_q <= last_next_d;
      decide_next_q <= decide_next_d;
      on_count_q <= on_count_d;
      in_service_q <= in_service_d;
      step_join_q <= step_join_d;
      pwm_q <= pwm_d;
      oe_q <= oe_d;
      guard_q <= guard_d;
      fast_pulse_q <= fast_pulse_d;
      phase_start_q <= start_service;
    end
  end

  assign pwm_o = pwm_q;
  assign pwm_oe_o = oe_q;
  assign phase_start_o = phase_start_q;
  assign credit_o = credit_q;
  assign driving_o = driving_q;

`ifndef SYNTHESIS
  // Pulse and gap monitors for the guard assertions. Every pulse that rose in MODE_LINEAR is
  // checked over its whole high time, also when a STEP held it, except where RELEASE cuts it. A
  // gap is checked at every rise decided in MODE_LINEAR while the pin stayed driven, because the
  // off-time count also runs from a fall that a fast mode forced.
  logic [LengthW-1:0] high_run_q;
  logic [LengthW-1:0] low_run_q;
  logic high_clean_q;
  logic low_clean_q;
  logic rise_now;
  logic fall_now;
  logic linear_now;
  logic release_cut;

  assign rise_now = !pwm_q && pwm_d;
  assign fall_now = pwm_q && !pwm_d;
  assign linear_now = mode_i == MODE_LINEAR;

  // RELEASE ends a pulse without the guard, but not while a fault or a stop has priority
  assign release_cut = mode_i == MODE_RELEASE && switching_i && !fault_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_run_q <= '0;
      low_run_q <= '0;
      high_clean_q <= 1'b0;
      low_clean_q <= 1'b0;
    end else begin
      if (rise_now) begin
        high_run_q   <= length_t'(1);
        high_clean_q <= linear_now;
      end else begin
        if (high_run_q != '1) begin
          high_run_q <= high_run_q + length_t'(1);
        end
      end
      if (fall_now) begin
        low_run_q   <= length_t'(1);
        low_clean_q <= oe_d;
      end else begin
        if (low_run_q != '1) begin
          low_run_q <= low_run_q + length_t'(1);
        end
        low_clean_q <= low_clean_q && oe_d;
      end
    end
  end
`endif

  `BVR_ASSERT(a_min_on_time,
              (fall_now && high_clean_q && !release_cut) |-> (high_run_q >= length_t'(ton_min_i)))
  `BVR_ASSERT(a_min_off_time,
              (rise_now && linear_now && low_clean_q) |-> (low_run_q >= length_t'(toff_min_i)))
  `BVR_ASSERT(a_repay_bounded, repay_q >= -RepayMax && repay_q <= RepayMax)
  `BVR_ASSERT(a_booking_sign, cycle_begin && !credit_clear |=>
              ($past(repay_q) >= 0 || booking_q <= 0) && ($past(repay_q) <= 0 || booking_q >= 0))
  `BVR_ASSERT(a_credit_cleared, credit_clear |=> credit_q == '0)
  `BVR_ASSERT(a_pending_not_repaid, decide_point && pending_q |=> !repay_live_q)
  `BVR_ASSERT(a_pending_cleared, credit_clear |=> !pending_q)
  `BVR_ASSERT(a_credit_quiet, !credit_clear && count_step == '0 && booking_q == '0 && !credit_remove_i
              |=> credit_q == $past(credit_q))
  `BVR_ASSERT(a_no_rise_in_fault, $past(fault_i) |-> !(pwm_o && !$past(pwm_o)))
  `BVR_ASSERT(a_pwm_needs_oe, pwm_o |-> pwm_oe_o)
  `BVR_ASSERT_KNOWN(a_oe_known, pwm_oe_o)
  `BVR_ASSERT_KNOWN(a_pwm_known, pwm_o)
  `BVR_ASSERT_KNOWN(a_start_known, phase_start_o)

endmodule
