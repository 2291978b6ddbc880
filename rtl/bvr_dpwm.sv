// Multiphase DPWM.
// A free-running 512-count carrier sets the switching-cycle boundary, and the duty register keeps
// the latest compensator output after the ripple canceller, or at four phases the mean of the
// last two. The active count selects each phase's offset from the constant table, and eight
// channels turn carrier, duty and offset into the tri-state PWM pins.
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

count_t carrier_q, carrier_d;
  logic cycle_start_q, cycle_start_d;
  duty_t corrected_duty;
  duty_t duty_q, duty_d;
  offset_row_t offset_target;
  phase_mask_t active_mask;
  phase_mask_t populated_mask;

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
        .hold_low_i   (hold_low_i),
        .pwm_o        (pwm_o[k]),
        .pwm_oe_o     (pwm_oe_o[k]),
        .phase_start_o(phase_start_o[k])
    );
  end

  assign cycle_start_o = cycle_start_q;
  assign driven_o = pwm_oe_o;

  `BVR_ASSERT(a_cycle_start_at_zero, cycle_start_o == (carrier_q == '0))
  `BVR_ASSERT(a_active_in_range, active_count_i <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_populated_in_range, cfg_i.populated <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_pwm_within_oe, (pwm_o & ~pwm_oe_o) == '0)
  `BVR_ASSERT_KNOWN(a_cycle_start_known, cycle_start_o)
  `BVR_ASSERT_KNOWN(a_phase_start_known, phase_start_o)
  `BVR_ASSERT_KNOWN(a_mode_known, mode_i)
  `BVR_ASSERT_KNOWN(a_controls_known, {switching_i, fault_i, hold_low_i, active_count_i})

endmodule
