// PID compensator
//
// Runs one parallel PID update per decimated sample and hands the duty
// command u to the DPWM exactly 9 clocks after the sample strobe. The kind of
// update (stopped, held, exit, start, swap or normal), its bank, limits and
// scaled coefficients are fixed in the entry clock and held for the update,
// while the PID datapath, the derivative filter and the preload and hand-back
// control walk it down eight stages. The loop gain is scaled by a power of
// two taken from the active phase count at each cycle start, through every
// hold and at once when the count rises, on Kp and Ki directly and on the
// derivative partly as a difference over up to four samples. The first update
// under a new shift keeps the integrator and takes the hand-back offset out.
module bvr_compensator
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  comp_cfg_t          cfg_i,
    input  pid_coef_t    [1:0] bank_coef_i,
    input  logic               active_bank_i,
    input  logic               cycle_start_i,
    input  phase_count_t       active_count_i,
    input  logic               x_valid_i,
    input  dec_t               x_data_i,
    input  logic               run_i,
    input  logic               hold_i,
    input  vref_t              vref_i,
    output logic               duty_valid_o,
    output duty_t              duty_o,
    output comp_status_t       status_o
);

  `include "bvr_assert.svh"

  localparam coef_t CoefMax = '1;

  // Coefficient times 2^shift, saturated to its register width
  function automatic coef_t scale_coef(coef_t value, gain_shift_t shift);
    logic [CoefW+(1<<GainShiftW)-2:0] scaled;
    scaled = {{((1 << GainShiftW) - 1) {1'b0}}, value} << shift;
    if (scaled > {{((1 << GainShiftW) - 1) {1'b0}}, CoefMax}) begin
      return CoefMax;
    end
    return scaled[CoefW-1:0];
  endfunction

  // Loop state
  // At one and two phases u is latched once in eight or four updates, so dx reaches back over
  // four samples there to keep the derivative noise from aliasing into the duty. A preload or
  // stopped update fills the whole history with its own sample.
  dec_t [SpanMax-1:0] x_history_q, x_history_d;
  duty_t u_prev_q;
  logic prev_held_q, prev_held_d;
  logic start_pending_q, start_pending_d;
  logic prev_bank_q, prev_bank_d;
  logic hold_seen_q, hold_seen_d;
  gain_shift_t gain_shift_q;
  gain_shift_t prev_shift_q, prev_shift_d;
  phase_count_t count_prev_q;
  logic count_rise;

  // Gain shift
  // Also loaded while held, so the count raised by the STEP set-all reaches the exit preload
  // even when the STEP falls between two cycle starts. A rising count is taken at once, because
  // the added phases start within one carrier cycle, while a falling one waits for the cycle
  // start after the leaving phase has ended its last pulse.
  assign count_rise = active_count_i > count_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_prev_q <= phase_count_t'(NumPhases);
      gain_shift_q <= '0;
    end else begin
      count_prev_q <= active_count_i;
      if (cycle_start_i || hold_i || count_rise) begin
        gain_shift_q <= comp_gain_shift(active_count_i);
      end
    end
  end

  // Entry decision
  update_kind_e entry_kind;

  always_comb begin
    if (!run_i) begin
      entry_kind = UPDATE_STOPPED;
    end else if (hold_i) begin
      entry_kind = UPDATE_HELD;
    end else if (prev_held_q || hold_seen_q) begin
      entry_kind = UPDATE_EXIT;
    end else if (start_pending_q) begin
      entry_kind = UPDATE_START;
    end else if (active_bank_i != prev_bank_q) begin
      entry_kind = UPDATE_SWAP;
    end else begin
      entry_kind = UPDATE_NORMAL;
    end
  end

  always_comb begin
    x_history_d = x_history_q;
    prev_held_d = prev_held_q;
    start_pending_d = start_pending_q;
    prev_bank_d = prev_bank_q;
    prev_shift_d = prev_shift_q;
    hold_seen_d = hold_seen_q | hold_i;
    if (x_valid_i) begin
      if (entry_kind == UPDATE_NORMAL) begin
        x_history_d = {x_history_q[SpanMax-2:0], x_data_i};
      end else if (entry_kind != UPDATE_HELD) begin
        x_history_d = {SpanMax{x_data_i}};
      end
      prev_held_d = entry_kind == UPDATE_HELD;
      start_pending_d = entry_kind == UPDATE_STOPPED;
      prev_bank_d = active_bank_i;
      prev_shift_d = gain_shift_q;
      hold_seen_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_history_q <= '0;
      prev_held_q <= 1'b0;
      start_pending_q <= 1'b1;
      prev_bank_q <= 1'b0;
      prev_shift_q <= '0;
      hold_seen_q <= 1'b0;
    end else begin
      x_history_q <= x_history_d;
      prev_held_q <= prev_held_d;
      start_pending_q <= start_pending_d;
      prev_bank_q <= prev_bank_d;
      prev_shift_q <= prev_shift_d;
      hold_seen_q <= hold_seen_d;
    end
  end

  // Entry operands
  // The coefficients go to the datapath in the entry clock, because the bank that was just
  // swapped out may be written while this update is still in flight.
  dec_t        entry_x_earlier;
  difference_t entry_dx;
  pid_coef_t   entry_coef;

  assign entry_x_earlier = x_history_q[derivative_span_sel(gain_shift_q)];
  assign entry_dx = DifferenceW'(x_data_i) - DifferenceW'(entry_x_earlier);

  always_comb begin
    entry_coef = bank_coef_i[active_bank_i];
    entry_coef.kp = scale_coef(entry_coef.kp, gain_shift_q);
    entry_coef.ki = scale_coef(entry_coef.ki, gain_shift_q);
    entry_coef.kd = scale_coef(entry_coef.kd, derivative_shift(gain_shift_q));
  end

  // Update control, held from entry to write-back
  logic [PipelineStages:1] stage_valid_q;
  update_kind_e kind_q;
  limits_t limits_q;
  logic bank_q;
  logic shift_changed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      kind_q <= UPDATE_NORMAL;
      limits_q <= '0;
      bank_q <= 1'b0;
      shift_changed_q <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[PipelineStages-1:1], x_valid_i};
      if (x_valid_i) begin
        kind_q <= entry_kind;
        limits_q <= '{u_min: cfg_i.u_min, u_max: cfg_i.u_max};
        bank_q <= active_bank_i;
        shift_changed_q <= gain_shift_q != prev_shift_q;
      end
    end
  end

  // Derivative filter
  deriv_t derivative;
  logic   derivative_load;
  logic   derivative_clear;

  assign derivative_load  = stage_valid_q[8] && kind_q == UPDATE_NORMAL;
  assign derivative_clear = stage_valid_q[8] && kind_q != UPDATE_NORMAL && kind_q != UPDATE_HELD;

  bvr_comp_derivative u_derivative (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_i      (x_valid_i),
      .kd_i         (entry_coef.kd),
      .kf_i         (entry_coef.kf),
      .dx_i         (entry_dx),
      .stage_valid_i(stage_valid_q[5:1]),
      .load_i       (derivative_load),
      .clear_i      (derivative_clear),
      .derivative_o (derivative)
  );

  // Preload and hand-back control
  acc_t  integral;
  duty_t feedforward;
  acc_t  proportional;
  wide_t integral_base;
  wide_t integral_true;
  logic  offset_dropped;
  acc_t  integral_preload;

  bvr_comp_handback u_handback (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stage_valid_i     (stage_valid_q[8:2]),
      .kind_i            (kind_q),
      .shift_changed_i   (shift_changed_q),
      .limits_i          (limits_q),
      .integral_i        (integral),
      .u_prev_i          (u_prev_q),
      .feedforward_i     (feedforward),
      .proportional_i    (proportional),
      .integral_base_o   (integral_base),
      .integral_true_o   (integral_true),
      .offset_dropped_o  (offset_dropped),
      .integral_preload_o(integral_preload)
  );

  // PID datapath
  duty_t u;
  logic  sat_high;
  logic  sat_low;

  bvr_comp_pid u_pid (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_i           (x_valid_i),
      .x_i               (x_data_i),
      .kp_i              (entry_coef.kp),
      .ki_i              (entry_coef.ki),
      .kff_i             (cfg_i.kff),
      .vref_i            (vref_i),
      .stage_valid_i     (stage_valid_q),
      .kind_i            (kind_q),
      .limits_i          (limits_q),
      .integral_base_i   (integral_base),
      .integral_true_i   (integral_true),
      .offset_dropped_i  (offset_dropped),
      .integral_preload_i(integral_preload),
      .derivative_i      (derivative),
      .integral_o        (integral),
      .feedforward_o     (feedforward),
      .proportional_o    (proportional),
      .u_o               (u),
      .sat_high_o        (sat_high),
      .sat_low_o         (sat_low)
  );

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_prev_q     <= '0;
      duty_valid_o <= 1'b0;
      duty_o       <= '0;
      status_o     <= '0;
    end else begin
      duty_valid_o <= stage_valid_q[8];
      if (stage_valid_q[8]) begin
        u_prev_q <= u;
        duty_o   <= u;
        status_o <= '{duty: u, sat_high: sat_high, sat_low: sat_low, bank: bank_q};
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned SinceW = 5;
  logic [SinceW-1:0] since_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_entry_q <= '1;
    end else if (x_valid_i) begin
      since_entry_q <= '0;
    end else if (since_entry_q != '1) begin
      since_entry_q <= since_entry_q + 1'b1;
    end
  end

  // Preload step check
  limits_t      limits_prev_q;
  update_kind_e kind_prev_q;
  logic         step_checked;
  duty_t        step_size;
  logic         limits_ordered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_prev_q <= '0;
      kind_prev_q   <= UPDATE_STOPPED;
    end else if (stage_valid_q[8]) begin
      limits_prev_q <= limits_q;
      kind_prev_q   <= kind_q;
    end
  end

  // A limit write between two updates lets a preload clamp u, and so do inverted limits. We only
  // check the step when the limits match the previous update's and its u lies inside them.
  assign step_checked = (kind_q == UPDATE_EXIT || kind_q == UPDATE_SWAP) &&
      limits_q == limits_prev_q && u_prev_q >= limits_q.u_min && u_prev_q <= limits_q.u_max;
  assign step_size = u >= u_prev_q ? u - u_prev_q : u_prev_q - u;
  assign limits_ordered = limits_q.u_min <= limits_q.u_max;
`endif

  `BVR_ASSERT_INIT(a_latency_fits, CompLatency == PipelineStages + 1 && CompLatency < SampleSpacing)
  `BVR_ASSERT_KNOWN(a_x_valid_known, x_valid_i)
  `BVR_ASSERT_KNOWN(a_duty_valid_known, duty_valid_o)
  `BVR_ASSERT(a_x_known, x_valid_i |-> !$isunknown({x_data_i, run_i, hold_i, active_bank_i}))
  `BVR_ASSERT(a_duty_known, duty_valid_o |-> !$isunknown(duty_o))
  `BVR_ASSERT(a_swap_on_bank_only,
              x_valid_i && entry_kind == UPDATE_SWAP |-> active_bank_i != prev_bank_q)
  `BVR_ASSERT(a_preload_step, stage_valid_q[8] && step_checked |-> step_size <= duty_t'(1))
  `BVR_ASSERT(a_exit_step, stage_valid_q[8] && kind_q == UPDATE_EXIT && limits_ordered &&
              limits_q == limits_prev_q && kind_prev_q != UPDATE_STOPPED
              |-> step_size <= duty_t'(1))
  `BVR_ASSERT(a_hold_loads_shift, hold_i |=> gain_shift_q == comp_gain_shift($past(active_count_i)))
  `BVR_ASSERT(a_rise_loads_shift,
              count_rise |=> gain_shift_q == comp_gain_shift($past(active_count_i)))
  `BVR_ASSERT(a_shift_waits, !cycle_start_i && !hold_i && !count_rise |=> $stable(gain_shift_q))
  `BVR_ASSERT(a_latency, duty_valid_o == (since_entry_q == SinceW'(CompLatency - 1)))
  `BVR_ASSERT(a_x_spacing, x_valid_i |-> since_entry_q >= SinceW'(SampleSpacing - 1))

endmodule
