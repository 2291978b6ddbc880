// Multiphase DPWM.
// A free-running 512-count carrier sets the switching-cycle boundary, and the duty register keeps
// the latest compensator output after the ripple canceller, or at four phases the mean of the
// last two. The active count selects each phase's offset from the constant table, and eight
// channels turn carrier, duty and offset into the tri-state PWM pins. When a fast mode ends, the
// mean of the channels' on-time credits is formed in a five-stage pipeline and taken out of every
// credit, so the channels pay back only their differences.
module bvr_dpwm
  import bvr_pkg::*;
(
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  dpwm_cfg_t                    cfg_i,
    input  logic                         duty_valid_i,
    input  duty_t                        duty_i,
    input  trim_array_t                  trim_i,
    input  phase_count_t                 active_count_i,
    input  fast_mode_e                   mode_i,
    input  logic                         switching_i,
    input  logic                         fault_i,
    input  logic                         hold_low_i,
    output logic         [NumPhases-1:0] pwm_o,
    output logic         [NumPhases-1:0] pwm_oe_o,
    output logic                         cycle_start_o,
    output phase_mask_t                  phase_start_o,
    output phase_mask_t                  driven_o
);

  `include "bvr_assert.svh"

  localparam int unsigned PairW = CreditW + 1;
  localparam int unsigned QuadW = CreditW + 2;
  localparam int unsigned TotalW = CreditW + 3;
  localparam int unsigned ProductW = TotalW + RecipW + 1;
  localparam int unsigned MeanShift = 15;
  localparam int unsigned RemoveLatency = 6;

  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [QuadW-1:0] quad_t;
  typedef logic signed [TotalW-1:0] total_t;
  typedef logic signed [ProductW-1:0] product_t;

  localparam product_t MeanRound = product_t'(1 << (MeanShift - 1));
  localparam product_t MeanLow = -product_t'(1 << (CreditW - 1));
  localparam product_t MeanHigh = product_t'((1 << (CreditW - 1)) - 1);

  count_t carrier_q, carrier_d;
  logic cycle_start_q, cycle_start_d;
  duty_t corrected_duty;
  duty_t duty_q, duty_d;
  offset_row_t offset_target;
  phase_mask_t active_mask;
  phase_mask_t populated_mask;

  // Credit mean
  credit_t [NumPhases-1:0] credit;
  phase_mask_t driving;
  phase_mask_t [RemoveLatency-1:1] member_q;
  phase_count_t member_count_q;
  recip_t recip_q;
  phase_count_t count_q;
  fast_mode_e mode_q;
  logic count_changed;
  logic linear_return;
  logic credit_clear_all;
  logic [RemoveLatency-1:0] remove_q;
  pair_t [NumPhases/2-1:0] pair_q;
  quad_t [NumPhases/4-1:0] quad_q;
  total_t total_q;
  product_t product_q;
  product_t mean_rounded;
  credit_t mean_q;

  // Master carrier
  assign carrier_d = carrier_q + count_t'(1);
  assign cycle_start_d = carrier_d == '0;

  // Ripple canceller and pair average
  bvr_dpwm_ripple u_ripple (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .carrier_i     (carrier_q),
      .duty_valid_i  (duty_valid_i),
      .duty_i        (duty_i),
      .active_count_i(active_count_i),
      .mode_i        (mode_i),
      .switching_i   (switching_i),
      .duty_o        (corrected_duty)
  );

  // Duty register. Channels read the next value, so a strobe counts in its own clock.
  assign duty_d = duty_valid_i ? corrected_duty : duty_q;

  // Offsets and masks
  always_comb begin
    offset_target = '0;
    for (int unsigned row = 1; row <= NumPhases; row++) begin
      if (active_count_i == phase_count_t'(row)) begin
        offset_target = PhaseOffsetTable[row];
      end
    end
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      active_mask[phase] = phase_count_t'(phase) < active_count_i;
      populated_mask[phase] = phase_count_t'(phase) < cfg_i.populated;
    end
  end

  // Credit mean, from the credits after the first LINEAR clock
  assign count_changed = active_count_i != count_q;
  assign credit_clear_all = !switching_i || fault_i || count_changed ||
      active_count_i < phase_count_t'(2);
  assign mean_rounded = (product_q + MeanRound) >>> MeanShift;

  // A return to LINEAR drops the removals still in the pipeline. Its own sum is taken before they
  // land and already holds the credits that they would take out.
  assign linear_return = mode_i == MODE_LINEAR && mode_q != MODE_LINEAR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      mode_q <= MODE_LINEAR;
      remove_q <= '0;
      member_q <= '0;
      member_count_q <= '0;
      recip_q <= '0;
      pair_q <= '0;
      quad_q <= '0;
      total_q <= '0;
      product_q <= '0;
      mean_q <= '0;
    end else begin
      count_q <= active_count_i;
      mode_q <= mode_i;
      remove_q[0] <= linear_return;
      for (int unsigned stage = 1; stage < RemoveLatency; stage++) begin
        remove_q[stage] <= remove_q[stage-1] && !credit_clear_all && !linear_return;
      end
      member_q[1] <= driving;
      for (int unsigned stage = 2; stage < RemoveLatency; stage++) begin
        member_q[stage] <= member_q[stage-1];
      end
      member_count_q <= phase_count_t'($countones(member_q[1]));
      recip_q <= phase_reciprocal(member_count_q);
      for (int unsigned pair = 0; pair < NumPhases / 2; pair++) begin
        pair_q[pair] <= pair_t'(credit[2*pair]) + pair_t'(credit[2*pair+1]);
      end
      for (int unsigned quad = 0; quad < NumPhases / 4; quad++) begin
        quad_q[quad] <= quad_t'(pair_q[2*quad]) + quad_t'(pair_q[2*quad+1]);
      end
      total_q <= total_t'(quad_q[0]) + total_t'(quad_q[1]);
      product_q <= product_t'(total_q) * product_t'({1'b0, recip_q});
      mean_q <= credit_t'(mean_rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
      // The carrier is 0 in the first clock after reset, so the strobe leaves reset high
      cycle_start_q <= 1'b1;
      duty_q <= '0;
    end else begin
      carrier_q <= carrier_d;
      cycle_start_q <= cycle_start_d;
      duty_q <= duty_d;
    end
  end

  for (genvar k = 0; k < NumPhases; k++) begin : g_channel
    bvr_dpwm_channel u_channel (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ton_min_i    (cfg_i.ton_min),
        .toff_min_i   (cfg_i.toff_min),
        .dither_en_i  (cfg_i.dither_en),
        .carrier_i    (carrier_q),
        .duty_i       (duty_d),
        .trim_i       (trim_i[k]),
        .active_i     (active_mask[k]),
        .offset_i     (offset_target[k]),
        .populated_i  (populated_mask[k]),
        .mode_i       (mode_i),
        .switching_i  (switching_i),
        .fault_i      (fault_i),
        .hold_low_i     (hold_low_i),
        .credit_clear_i (count_changed || active_count_i < phase_count_t'(2)),
        .credit_remove_i(remove_q[RemoveLatency-1] && member_q[RemoveLatency-1][k] &&
                         !credit_clear_all),
        .credit_mean_i  (mean_q),
        .pwm_o          (pwm_o[k]),
        .pwm_oe_o       (pwm_oe_o[k]),
        .phase_start_o  (phase_start_o[k]),
        .credit_o       (credit[k]),
        .driving_o      (driving[k])
    );
  end

  assign cycle_start_o = cycle_start_q;
  assign driven_o = pwm_oe_o;

  `BVR_ASSERT(a_cycle_start_at_zero, cycle_start_o == (carrier_q == '0))
  `BVR_ASSERT(a_active_in_range, active_count_i <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_populated_in_range, cfg_i.populated <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_pwm_within_oe, (pwm_o & ~pwm_oe_o) == '0)
  `BVR_ASSERT(a_one_removal, $onehot0(remove_q))
  `BVR_ASSERT(a_mean_in_range,
              remove_q[RemoveLatency-2] |-> mean_rounded >= MeanLow && mean_rounded <= MeanHigh)
  `BVR_ASSERT_KNOWN(a_cycle_start_known, cycle_start_o)
  `BVR_ASSERT_KNOWN(a_phase_start_known, phase_start_o)
  `BVR_ASSERT_KNOWN(a_mode_known, mode_i)
  `BVR_ASSERT_KNOWN(a_controls_known, {switching_i, fault_i, hold_low_i, active_count_i})

endmodule
