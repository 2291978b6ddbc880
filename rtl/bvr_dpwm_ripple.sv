// Ripple canceller and pair average of the DPWM duty.
// We keep a slow estimate of u for each of the eight 64-clock slots of the carrier and subtract
// from each new u its slot's deviation from the mean of the eight, so phases that sample u in
// different slots see the same duty. The correction of the expected slot waits in a register, so
// the strobe clock only subtracts and saturates, and the estimate update and the next correction
// run in a pipeline behind the strobe. Below eight phases the estimates learn four times faster,
// because at 1/16 the pattern of a load locked to the carrier walked the phase currents to the
// per-phase overcurrent level at two to seven phases. At four phases the output is instead the
// rounded mean of this and the previous canceller output, so no two phases share the noise of
// one update.
module bvr_dpwm_ripple
  import bvr_pkg::*;
(
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  count_t       carrier_i,
    input  logic         duty_valid_i,
    input  duty_t        duty_i,
    input  phase_count_t active_count_i,
    input  fast_mode_e   mode_i,
    input  logic         switching_i,
    output duty_t        duty_o
);

  `include "bvr_assert.svh"

  localparam int unsigned SlotW = 3;
  localparam int unsigned Slots = 1 << SlotW;
  localparam int unsigned EstimateFracW = 8;
  localparam int unsigned EstimateW = DutyW + EstimateFracW;
  localparam int unsigned EstimateSumW = EstimateW + SlotW;
  localparam int unsigned DeviationW = EstimateSumW + 1;
  localparam int unsigned RoundedW = DeviationW - EstimateFracW - SlotW;
  localparam int unsigned CorrectionW = 11;
  localparam int unsigned CorrectedW = DutyW + 2;
  localparam int unsigned EightShift = 4;
  localparam int unsigned FewShift = 2;
  localparam int unsigned StepW = DutyW + EstimateFracW - FewShift + 1;
  localparam int unsigned PairSumW = DutyW + 1;
  localparam int unsigned PairOffsetW = DutyW + 2;
  localparam phase_count_t CancelCountMin = phase_count_t'(2);
  localparam phase_count_t PairCount = phase_count_t'(4);
  localparam phase_count_t EightCount = phase_count_t'(8);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [EstimateW-1:0] estimate_t;
  typedef logic [EstimateW-FewShift-1:0] shrink_t;
  typedef logic [EstimateSumW-1:0] estimate_sum_t;
  typedef logic signed [DeviationW-1:0] deviation_t;
  typedef logic signed [RoundedW-1:0] rounded_t;
  typedef logic signed [CorrectionW-1:0] correction_t;
  typedef logic signed [CorrectedW-1:0] corrected_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic [PairSumW-1:0] pair_sum_t;
  typedef logic signed [PairOffsetW-1:0] pair_offset_t;

  localparam estimate_t EstimateMax = estimate_t'((1 << EstimateW) - (1 << EstimateFracW) + 7);
  localparam estimate_sum_t EstimateSumMax = estimate_sum_t'(Slots * EstimateMax);
  localparam deviation_t DeviationRound = deviation_t'(1 << (EstimateFracW + SlotW - 1));
  localparam rounded_t CorrectionMin = rounded_t'(-(1 << (CorrectionW - 1)));
  localparam rounded_t CorrectionMax = rounded_t'((1 << (CorrectionW - 1)) - 1);
  localparam corrected_t DutyMax = corrected_t'((1 << DutyW) - 1);
  localparam pair_sum_t PairCeiling = pair_sum_t'(1 << DutyW);
  localparam estimate_t EightRound = estimate_t'(1 << (EightShift - 1));
  localparam estimate_t FewRound = estimate_t'(1 << (FewShift - 1));
  localparam int unsigned LearnStages = 3;

  // Strobe clock
  logic unused_carrier;
  slot_t slot;
  logic engaged;
  logic count_steady;
  logic seeded_now;
  logic in_slot;
  logic apply;
  logic reseed;
  logic learn;
  corrected_t difference;
  corrected_t corrected;

  phase_count_t count_q;
  logic seeded_q, seeded_d;
  slot_t expected_q, expected_d;
  slot_t strobe_slot_q, strobe_slot_d;
  duty_t sample_q, sample_d;
  logic reseed_q;
  logic [LearnStages-1:0] learn_q, learn_d;
  logic eight_q, eight_d;

  // Estimates and their update
  estimate_t estimate_q[Slots];
  estimate_t estimate_d[Slots];
  estimate_sum_t sum_q, sum_d;
  shrink_t shrink_q, shrink_d;
  step_t step_q, step_d;

  // Correction of the expected slot
  estimate_t next_estimate_q;
  deviation_t deviation_q, deviation_d;
  rounded_t rounded;
  rounded_t clamped;
  correction_t correction_q, correction_d;

  // Pair average at four phases
  duty_t canceller_duty;
  logic pair_engaged;
  logic pair;
  pair_sum_t pair_sum;
  pair_sum_t plain_sum;
  pair_sum_t corrected_sum;
  pair_sum_t floor_sum;
  pair_sum_t ceiling_sum;
  pair_offset_t pair_offset_q, pair_offset_d;
  duty_t previous_q, previous_d;
  logic paired_q, paired_d;

  // Engagement and slot
  assign unused_carrier = ^carrier_i[CarrierW-SlotW-1:0];
  assign slot = carrier_i[CarrierW-1-:SlotW];
  assign engaged = switching_i && active_count_i >= CancelCountMin;
  assign count_steady = active_count_i == count_q;
  assign seeded_now = seeded_q && engaged && count_steady;
  assign in_slot = slot == expected_q;
  assign apply = seeded_now && in_slot;
  assign reseed = duty_valid_i && engaged && !seeded_now;
  assign learn = duty_valid_i && seeded_now;

  // Subtract and saturate, the only work in the strobe clock
  assign difference = corrected_t'(duty_i) - corrected_t'(correction_q);

  always_comb begin
    corrected = difference;
    if (difference < 0) begin
      corrected = '0;
    end else if (difference > DutyMax) begin
      corrected = DutyMax;
    end
  end

  assign canceller_duty = apply ? duty_t'(corrected) : duty_i;

  // Pair average. Adding u' would put a second add behind the subtract, so we add u to the
  // previous output less the correction, held ready in pair_offset_q, and let the sign of the
  // subtract pick that sum or the one of a saturated u'.
  assign pair_engaged = switching_i && active_count_i == PairCount && mode_i == MODE_LINEAR;
  assign pair = paired_q && pair_engaged;
  assign pair_offset_d = pair_offset_t'(previous_q) - pair_offset_t'(correction_q);
  assign plain_sum = pair_sum_t'(duty_i) + pair_sum_t'(previous_q) + pair_sum_t'(1);
  assign corrected_sum = pair_sum_t'(pair_offset_t'(duty_i) + pair_offset_q + pair_offset_t'(1));
  assign floor_sum = pair_sum_t'(previous_q) + pair_sum_t'(1);
  assign ceiling_sum = pair_sum_t'(previous_q) + PairCeiling;

  always_comb begin
    pair_sum = plain_sum;
    if (apply) begin
      if (difference < 0) begin
        pair_sum = floor_sum;
      end else if (difference > DutyMax) begin
        pair_sum = ceiling_sum;
      end else begin
        pair_sum = corrected_sum;
      end
    end
  end

  assign duty_o = pair ? duty_t'(pair_sum >> 1) : canceller_duty;

  assign previous_d = duty_valid_i ? canceller_duty : previous_q;
  // Only four phases engage the average, so a set flag already means N held at four
  assign paired_d = pair_engaged && (duty_valid_i || paired_q);

  // Strobe state
  assign seeded_d = engaged && (duty_valid_i || (seeded_q && count_steady));
  assign expected_d = duty_valid_i ? slot + slot_t'(1) : expected_q;
  assign strobe_slot_d = duty_valid_i ? slot : strobe_slot_q;
  assign sample_d = duty_valid_i ? duty_i : sample_q;
  assign eight_d = duty_valid_i ? active_count_i == EightCount : eight_q;
  assign learn_d = {learn_q[LearnStages-2:0], learn};

  // Estimate update: E - ((E + 8) >> 4) + 16 u at eight phases, E - ((E + 2) >> 2) + 64 u below
  always_comb begin
    if (eight_q) begin
      shrink_d = shrink_t'((estimate_q[strobe_slot_q] + EightRound) >> EightShift);
      step_d = step_t'({sample_q, (EstimateFracW - EightShift)'(0)}) - step_t'(shrink_q);
    end else begin
      shrink_d = shrink_t'((estimate_q[strobe_slot_q] + FewRound) >> FewShift);
      step_d = step_t'({sample_q, (EstimateFracW - FewShift)'(0)}) - step_t'(shrink_q);
    end
  end

  always_comb begin
    estimate_d = estimate_q;
    sum_d = sum_q;
    if (reseed_q) begin
      for (int unsigned index = 0; index < Slots; index++) begin
        estimate_d[index] = {sample_q, EstimateFracW'(0)};
      end
      sum_d = {sample_q, (EstimateFracW + SlotW)'(0)};
    end else if (learn_q[LearnStages-1]) begin
      estimate_d[strobe_slot_q] = estimate_q[strobe_slot_q] + estimate_t'(step_q);
      sum_d = sum_q + estimate_sum_t'(step_q);
    end
  end

  // Next correction: (8 E - F + 1024) >>> 11, clamped
  assign deviation_d = deviation_t'({next_estimate_q, SlotW'(0)}) - deviation_t'(sum_q) +
      DeviationRound;
  assign rounded = rounded_t'(deviation_q >>> (EstimateFracW + SlotW));

  always_comb begin
    clamped = rounded;
    if (rounded < CorrectionMin) begin
      clamped = CorrectionMin;
    end else if (rounded > CorrectionMax) begin
      clamped = CorrectionMax;
    end
  end

  assign correction_d = correction_t'(clamped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      seeded_q <= 1'b0;
      expected_q <= slot_t'(1);
      strobe_slot_q <= '0;
      sample_q <= '0;
      eight_q <= 1'b0;
      reseed_q <= 1'b0;
      learn_q <= '0;
      estimate_q <= '{default: '0};
      sum_q <= '0;
      shrink_q <= '0;
      step_q <= '0;
      next_estimate_q <= '0;
      deviation_q <= '0;
      correction_q <= '0;
      previous_q <= '0;
      pair_offset_q <= '0;
      paired_q <= 1'b0;
    end else begin
      count_q <= active_count_i;
      seeded_q <= seeded_d;
      expected_q <= expected_d;
      strobe_slot_q <= strobe_slot_d;
      sample_q <= sample_d;
      eight_q <= eight_d;
      reseed_q <= reseed;
      learn_q <= learn_d;
      estimate_q <= estimate_d;
      sum_q <= sum_d;
      shrink_q <= shrink_d;
      step_q <= step_d;
      next_estimate_q <= estimate_q[expected_q];
      deviation_q <= deviation_d;
      correction_q <= correction_d;
      previous_q <= previous_d;
      pair_offset_q <= pair_offset_d;
      paired_q <= paired_d;
    end
  end

`ifndef SYNTHESIS
  // Clocks since the last strobe, saturated, the sum of the estimates and the pair bounds
  localparam int unsigned StrobeSpacing = 64;
  logic [7:0] since_strobe_q;
  logic [EstimateSumW+1:0] estimate_total;
  duty_t pair_low;
  duty_t pair_high;
  pair_sum_t pair_exact;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_strobe_q <= 8'(StrobeSpacing);
    end else if (duty_valid_i) begin
      since_strobe_q <= 8'(1);
    end else if (since_strobe_q < 8'(StrobeSpacing)) begin
      since_strobe_q <= since_strobe_q + 8'(1);
    end
  end

  always_comb begin
    estimate_total = '0;
    for (int unsigned index = 0; index < Slots; index++) begin
      estimate_total = estimate_total + (EstimateSumW + 2)'(estimate_q[index]);
    end
  end

  assign pair_low   = canceller_duty < previous_q ? canceller_duty : previous_q;
  assign pair_high  = canceller_duty < previous_q ? previous_q : canceller_duty;
  assign pair_exact = pair_sum_t'(canceller_duty) + pair_sum_t'(previous_q) + pair_sum_t'(1);
`endif

  `BVR_ASSERT(a_strobe_spacing, duty_valid_i |-> since_strobe_q >= 8'(StrobeSpacing))
  `BVR_ASSERT(a_sum_range, sum_q <= EstimateSumMax)
  `BVR_ASSERT(a_sum_matches, estimate_total == (EstimateSumW + 2)'(sum_q))
  `BVR_ASSERT(a_correction_range, clamped >= CorrectionMin && clamped <= CorrectionMax)
  `BVR_ASSERT(a_corrected_range, duty_valid_i |-> (corrected >= 0 && corrected <= DutyMax))
  `BVR_ASSERT(a_bypass_exact, (duty_valid_i && !apply && !pair) |-> duty_o == duty_i)
  `BVR_ASSERT(a_paired_at_four, paired_q |-> count_q == PairCount)
  `BVR_ASSERT(a_pair_exact, (duty_valid_i && pair) |-> pair_sum == pair_exact)
  `BVR_ASSERT(a_one_phase_bypassed,
              (duty_valid_i && active_count_i < CancelCountMin) |-> duty_o == duty_i)
  `BVR_ASSERT(a_pair_between, (duty_valid_i && pair) |-> duty_o >= pair_low && duty_o <= pair_high)
  `BVR_ASSERT(a_duty_known, duty_valid_i |-> !$isunknown(duty_o))
  `BVR_ASSERT_KNOWN(a_state_known, {seeded_q, expected_q, correction_q, paired_q, previous_q,
                                    pair_offset_q})

  for (genvar index = 0; index < Slots; index++) begin : g_estimate_check
    `BVR_ASSERT(a_estimate_range, estimate_q[index] <= EstimateMax)
  end

endmodule
