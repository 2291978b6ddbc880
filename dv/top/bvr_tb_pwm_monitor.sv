// Pin rules of the PWM outputs, checked on every clock
module bvr_tb_pwm_monitor
  import bvr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumPhases-1:0] pwm_i,
    input logic [NumPhases-1:0] pwm_oe_i,
    input logic [    VrefW-1:0] vref_i,
    input logic                 pgood_i,
    input logic                 fault_i,
    input logic                 scl_oe_i,
    input logic                 sda_oe_i,
    input fast_mode_e           mode_i
);

  int unsigned ton_min = CfgDefault.dpwm.ton_min;
  int unsigned toff_min = CfgDefault.dpwm.toff_min;
  int unsigned populated = CfgDefault.dpwm.populated;

  int unsigned error_count = 0;
  int unsigned max_reports = 10;
  string first_error = "";

  // Statistics
  longint unsigned pulses = 0;
  longint unsigned fast_clocks = 0;
  longint unsigned fault_rise_clocks = 0;
  int unsigned min_pulse = 0;
  int unsigned min_gap = 0;

  // Per-phase state
  int unsigned high_clocks[NumPhases];
  int unsigned low_clocks[NumPhases];
  bit pulse_exempt[NumPhases];
  bit gap_exempt[NumPhases];
  logic [NumPhases-1:0] pwm_q;

  int unsigned clocks_out_of_reset = 0;
  bit fast_now = 1'b0;

  // Fast-mode view: the mode input leads the pins by one clock, so a short
  // history of it covers every pin edge that a mode change causes. Cycles
  // after an exit may start late under the off-time guard, so fast_now stays
  // up for toff_min plus a margin after the last fast clock.
  localparam int ModeHistory = 3;
  fast_mode_e mode_q[ModeHistory];
  bit step_recent = 1'b0;
  bit release_recent = 1'b0;
  int unsigned since_fast = 1 << 30;

  task automatic flag(input string msg);
    error_count++;
    if (first_error == "") first_error = msg;
    if (error_count <= max_reports) $display("%t monitor: %s", $time, msg);
  endtask

  initial begin
    for (int k = 0; k < NumPhases; k++) begin
      high_clocks[k]  = 0;
      low_clocks[k]   = 0;
      pulse_exempt[k] = 1'b1;
      gap_exempt[k]   = 1'b1;
    end
    pwm_q = '0;
    foreach (mode_q[i]) mode_q[i] = MODE_LINEAR;
    min_pulse = 1 << 30;
    min_gap = 1 << 30;
  end

  // Nothing is judged before the first reset
  bit reset_seen = 1'b0;

  always @(negedge rst_ni) reset_seen = 1'b1;

  // Outputs take their reset values as soon as the pin reset is asserted
  always @(negedge rst_ni) begin
    #1;
    if (pwm_i !== '0 || pwm_oe_i !== '0 || vref_i !== '0 || pgood_i !== 1'b0 ||
        fault_i !== 1'b0 || scl_oe_i !== 1'b0 || sda_oe_i !== 1'b0)
      flag("outputs not at reset values right after reset assertion");
  end

  always @(posedge clk_i) begin
    logic [NumPhases-1:0] high;
    logic [NumPhases-1:0] populated_mask;
    bit fast;
    bit fast_pins;

    populated_mask = (NumPhases'(1) << populated) - 1;
    if (populated >= NumPhases) populated_mask = '1;

    if (!reset_seen) begin
      clocks_out_of_reset = 0;
    end else if (!rst_ni) begin
      clocks_out_of_reset = 0;
      if (pwm_i !== '0 || pwm_oe_i !== '0 || vref_i !== '0 || pgood_i !== 1'b0 || fault_i !== 1'b0)
        flag("outputs not at reset values during reset");
      for (int k = 0; k < NumPhases; k++) begin
        pulse_exempt[k] = 1'b1;
        gap_exempt[k]   = 1'b1;
        high_clocks[k]  = 0;
        low_clocks[k]   = 0;
      end
      pwm_q = '0;
      foreach (mode_q[i]) mode_q[i] = MODE_LINEAR;
      since_fast = 1 << 30;
    end else begin
      clocks_out_of_reset++;

      // Mode history
      for (int i = ModeHistory - 1; i > 0; i--) mode_q[i] = mode_q[i-1];
      mode_q[0] = mode_i;
      step_recent = 1'b0;
      release_recent = 1'b0;
      foreach (mode_q[i]) begin
        if (mode_q[i] == MODE_STEP) step_recent = 1'b1;
        if (mode_q[i] == MODE_RELEASE) release_recent = 1'b1;
      end

      // No X outside reset (two clocks of synchronizer after the pin)
      if (clocks_out_of_reset > 2 && $isunknown(
              {pwm_i, pwm_oe_i, vref_i, pgood_i, fault_i, scl_oe_i, sda_oe_i}
          ))
        flag("X or Z on an output outside reset");

      high = pwm_i & pwm_oe_i;
      fast_pins = ((high & populated_mask) == populated_mask) && populated > 1;
      if (fast_pins) fast_clocks++;
      fast = fast_pins || step_recent || release_recent;
      if (fast) since_fast = 0;
      else if (since_fast < (1 << 30)) since_fast++;
      fast_now = since_fast <= toff_min + 4;

      if (pgood_i === 1'b1 && fault_i === 1'b1) flag("pgood_o and fault_o both high");

      for (int k = 0; k < NumPhases; k++) begin
        if (pwm_oe_i[k] === 1'b0 && pwm_i[k] !== 1'b0)
          flag($sformatf("phase %0d: pwm_o high while tri-stated", k));

        if (fault_i === 1'b1 && pwm_i[k] === 1'b1 && pwm_q[k] !== 1'b1)
          flag($sformatf("phase %0d: rising edge while fault_o is high", k));

        if (high[k]) begin
          if (!pwm_q[k]) begin
            // Rising edge, judge the gap before it unless STEP forced the rise
            if (!gap_exempt[k] && !fast_pins && !step_recent) begin
              if (low_clocks[k] < min_gap) min_gap = low_clocks[k];
              if (low_clocks[k] < toff_min)
                flag($sformatf("phase %0d: off time %0d < %0d clocks", k, low_clocks[k], toff_min));
            end
            high_clocks[k]  = 0;
            pulse_exempt[k] = fast;
          end
          high_clocks[k]++;
          // A STEP that crosses a LINEAR pulse leaves its on-time guard in force
          if (release_recent) pulse_exempt[k] = 1'b1;
        end else begin
          if (pwm_q[k]) begin
            // Falling edge, judge the pulse
            pulses++;
            if (release_recent) pulse_exempt[k] = 1'b1;
            if (!pulse_exempt[k]) begin
              if (high_clocks[k] < min_pulse) min_pulse = high_clocks[k];
              if (high_clocks[k] < ton_min)
                flag($sformatf("phase %0d: on time %0d < %0d clocks", k, high_clocks[k], ton_min));
            end
            low_clocks[k] = 0;
            gap_exempt[k] = 1'b0;
          end
          if (pwm_oe_i[k] === 1'b1) low_clocks[k]++;
          else gap_exempt[k] = 1'b1;
        end
      end
      pwm_q = high;
    end
  end

endmodule
