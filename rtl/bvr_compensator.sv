// PID compensator
//
// Runs one parallel PID update per decimated sample and hands the duty
// command u to the DPWM exactly 9 clocks after the sample strobe. The kind
// of update (stopped, held, exit, start, swap or normal) and the bank tag are
// fixed in the entry clock, then the arithmetic walks down a pipeline with at
// most one multiply or one wide add per stage. The integrator, derivative and
// output state is written back once at the end, long before the next sample.
// An exit preload records how far it moved the integrator, and normal updates
// bleed a quarter of that hand-back offset out again, so repeated fast modes
// cannot walk the integrator away. Kp, Ki and Kd are scaled by a power of two
// taken from the active phase count at each cycle start, and a change of that
// shift is handed over with a preload like a bank swap.
module bvr_compensator
  import bvr_pkg::*;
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

  // Widths
  localparam int unsigned IntW = AccW - AccFracW;
  localparam int unsigned DifferenceW = DecW + 1;
  localparam int unsigned SampleProductW = CoefW + 1 + DecW;
  localparam int unsigned DifferenceProductW = CoefW + 1 + DifferenceW;
  localparam int unsigned FilterProductW = CoefW + 1 + DerivW;
  localparam int unsigned FeedforwardProductW = VrefW + CoefW;
  localparam int unsigned DerivativeSumW = DifferenceProductW - (KdFracW - DerivFracW + 2) + 1;
  localparam int unsigned WideW = AccW + 2;
  localparam int unsigned WideIntW = WideW - AccFracW;
  localparam int unsigned PipelineStages = 8;

  // Shifts between formats
  localparam int unsigned ProportionalShift = AccFracW - KpFracW - 2;
  localparam int unsigned IntegralShift = KiFracW + 2 - AccFracW;
  localparam int unsigned FilterShift = KfFracW;
  localparam int unsigned DifferenceShift = KdFracW + 2 - DerivFracW;
  localparam int unsigned DerivativeShift = AccFracW - DerivFracW;

  // Half an LSB of each rounded result
  localparam int IntegralRound = 1 << (IntegralShift - 1);
  localparam int FilterRound = 1 << (FilterShift - 1);
  localparam int DifferenceRound = 1 << (DifferenceShift - 1);

  localparam coef_t CoefMax = '1;

  // Integrator clamp, plus or minus 2^30
  localparam acc_t IntegralMax = acc_t'((64'sd1 <<< (AccW - 2)) - 1);
  localparam acc_t IntegralMin = acc_t'(-(64'sd1 <<< (AccW - 2)));
  localparam logic signed [DerivW-1:0] DerivativeMax = {1'b0, {(DerivW - 1) {1'b1}}};
  localparam logic signed [DerivW-1:0] DerivativeMin = {1'b1, {(DerivW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    UPDATE_NORMAL  = 3'd0,
    UPDATE_STOPPED = 3'd1,
    UPDATE_HELD    = 3'd2,
    UPDATE_EXIT    = 3'd3,
    UPDATE_START   = 3'd4,
    UPDATE_SWAP    = 3'd5
  } update_kind_e;

  typedef logic signed [IntW-1:0] int_t;
  typedef logic signed [WideIntW-1:0] wide_int_t;

  typedef struct packed {
    duty_t u_min;
    duty_t u_max;
  } limits_t;

  // Clamp to [low, high], upper bound checked first
  function automatic duty_t sat_duty(int_t value, duty_t low, duty_t high);
    int_t low_extended;
    int_t high_extended;
    low_extended  = int_t'({1'b0, low});
    high_extended = int_t'({1'b0, high});
    if (value > high_extended) begin
      return high;
    end else if (value < low_extended) begin
      return low;
    end
    return duty_t'(value);
  endfunction

  // Coefficient times 2^shift, saturated to its register width
  function automatic coef_t scale_coef(coef_t value, gain_shift_t shift);
    logic [CoefW+(1<<GainShiftW)-2:0] scaled;
    scaled = {{((1 << GainShiftW) - 1) {1'b0}}, value} << shift;
    if (scaled > {{((1 << GainShiftW) - 1) {1'b0}}, CoefMax}) begin
      return CoefMax;
    end
    return scaled[CoefW-1:0];
  endfunction

  function automatic acc_t sat_integral(logic signed [WideW-1:0] value);
    if (value > WideW'(IntegralMax)) begin
      return IntegralMax;
    end else if (value < WideW'(IntegralMin)) begin
      return IntegralMin;
    end
    return acc_t'(value);
  endfunction

  // Loop state
  acc_t integral_q, integral_d;
  acc_t offset_q, offset_d;
  logic signed [DerivW-1:0] derivative_prev_q, derivative_prev_d;
  dec_t x_prev_q, x_prev_d;
  duty_t u_prev_q, u_prev_d;
  duty_t u_hold_q, u_hold_d;
  logic prev_held_q, prev_held_d;
  logic start_pending_q, start_pending_d;
  logic prev_bank_q, prev_bank_d;
  logic hold_seen_q, hold_seen_d;
  gain_shift_t gain_shift_q;
  gain_shift_t prev_shift_q, prev_shift_d;

  // Gain shift, taken at each cycle start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_shift_q <= '0;
    end else if (cycle_start_i) begin
      gain_shift_q <= comp_gain_shift(active_count_i);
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
    end else if (active_bank_i != prev_bank_q || gain_shift_q != prev_shift_q) begin
      entry_kind = UPDATE_SWAP;
    end else begin
      entry_kind = UPDATE_NORMAL;
    end
  end

  always_comb begin
    x_prev_d = x_prev_q;
    prev_held_d = prev_held_q;
    start_pending_d = start_pending_q;
    prev_bank_d = prev_bank_q;
    prev_shift_d = prev_shift_q;
    hold_seen_d = hold_seen_q | hold_i;
    if (x_valid_i) begin
      if (entry_kind != UPDATE_HELD) begin
        x_prev_d = x_data_i;
      end
      prev_held_d = entry_kind == UPDATE_HELD;
      start_pending_d = entry_kind == UPDATE_STOPPED;
      prev_bank_d = active_bank_i;
      prev_shift_d = gain_shift_q;
      hold_seen_d = 1'b0;
    end
  end

  // Entry registers
  logic s1_valid_q;
  update_kind_e s1_kind_q;
  logic s1_hold_stored_q;
  logic s1_bank_q;
  dec_t s1_x_q;
  logic signed [DifferenceW-1:0] s1_dx_q;
  pid_coef_t s1_coef_q;
  comp_cfg_t s1_cfg_q;
  vref_t s1_vref_q;

  logic signed [DifferenceW-1:0] entry_dx;
  pid_coef_t entry_coef;

  assign entry_dx = DifferenceW'(x_data_i) - DifferenceW'(x_prev_q);

  always_comb begin
    entry_coef = bank_coef_i[active_bank_i];
    entry_coef.kp = scale_coef(entry_coef.kp, gain_shift_q);
    entry_coef.ki = scale_coef(entry_coef.ki, gain_shift_q);
    entry_coef.kd = scale_coef(entry_coef.kd, gain_shift_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= UPDATE_NORMAL;
      s1_hold_stored_q <= 1'b0;
      s1_bank_q <= 1'b0;
      s1_x_q <= '0;
      s1_dx_q <= '0;
      s1_coef_q <= '0;
      s1_cfg_q <= '0;
      s1_vref_q <= '0;
    end else begin
      s1_valid_q <= x_valid_i;
      if (x_valid_i) begin
        s1_kind_q <= entry_kind;
        s1_hold_stored_q <= prev_held_q;
        s1_bank_q <= active_bank_i;
        s1_x_q <= x_data_i;
        s1_dx_q <= entry_dx;
        // Copied now because the bank that was just swapped out may be
        // written while this update is still in flight
        s1_coef_q <= entry_coef;
        s1_cfg_q <= cfg_i;
        s1_vref_q <= vref_i;
      end
    end
  end

  // Stage 1: products
  logic signed [SampleProductW-1:0] proportional_product;
  logic signed [SampleProductW-1:0] integral_product;
  logic signed [DifferenceProductW-1:0] difference_product;
  logic signed [FilterProductW-1:0] filter_product;
  logic [FeedforwardProductW-1:0] feedforward_product;
  logic signed [CoefW:0] kp_operand;
  logic signed [CoefW:0] ki_operand;
  logic signed [CoefW:0] kd_operand;
  logic signed [CoefW:0] kf_operand;

  assign kp_operand = $signed({1'b0, s1_coef_q.kp});
  assign ki_operand = $signed({1'b0, s1_coef_q.ki});
  assign kd_operand = $signed({1'b0, s1_coef_q.kd});
  assign kf_operand = $signed({1'b0, s1_coef_q.kf});

  assign proportional_product = SampleProductW'(kp_operand) * SampleProductW'(s1_x_q);
  assign integral_product = SampleProductW'(ki_operand) * SampleProductW'(s1_x_q);
  assign difference_product = DifferenceProductW'(kd_operand) * DifferenceProductW'(s1_dx_q);
  assign filter_product = FilterProductW'(kf_operand) * FilterProductW'(derivative_prev_q);
  assign feedforward_product = FeedforwardProductW'(s1_vref_q) * FeedforwardProductW'(s1_cfg_q.kff);

  logic s2_valid_q;
  update_kind_e s2_kind_q;
  logic s2_hold_stored_q;
  logic s2_bank_q;
  limits_t s2_limits_q;
  logic signed [SampleProductW-1:0] s2_proportional_product_q;
  logic signed [SampleProductW-1:0] s2_integral_product_q;
  logic signed [DifferenceProductW-1:0] s2_difference_product_q;
  logic signed [FilterProductW-1:0] s2_filter_product_q;
  logic [FeedforwardProductW-1:0] s2_feedforward_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_kind_q <= UPDATE_NORMAL;
      s2_hold_stored_q <= 1'b0;
      s2_bank_q <= 1'b0;
      s2_limits_q <= '0;
      s2_proportional_product_q <= '0;
      s2_integral_product_q <= '0;
      s2_difference_product_q <= '0;
      s2_filter_product_q <= '0;
      s2_feedforward_product_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_kind_q <= s1_kind_q;
        s2_hold_stored_q <= s1_hold_stored_q;
        s2_bank_q <= s1_bank_q;
        s2_limits_q <= '{u_min: s1_cfg_q.u_min, u_max: s1_cfg_q.u_max};
        s2_proportional_product_q <= proportional_product;
        s2_integral_product_q <= integral_product;
        s2_difference_product_q <= difference_product;
        s2_filter_product_q <= filter_product;
        s2_feedforward_product_q <= feedforward_product;
      end
    end
  end

  // Stage 2: rounding and alignment
  acc_t proportional;
  acc_t integral_step;
  logic signed [DerivativeSumW-1:0] filter_term;
  logic signed [DerivativeSumW-1:0] difference_term;
  duty_t feedforward_duty;
  duty_t hold_now;
  logic signed [FilterProductW-1:0] filter_rounded;
  logic signed [DifferenceProductW-1:0] difference_rounded;
  logic signed [SampleProductW-1:0] integral_rounded;

  assign proportional = acc_t'(s2_proportional_product_q) <<< ProportionalShift;
  assign integral_rounded = s2_integral_product_q + SampleProductW'(IntegralRound);
  assign integral_step = acc_t'(integral_rounded) >>> IntegralShift;
  assign filter_rounded = s2_filter_product_q + FilterProductW'(FilterRound);
  assign filter_term = DerivativeSumW'(filter_rounded >>> FilterShift);
  assign difference_rounded = s2_difference_product_q + DifferenceProductW'(DifferenceRound);
  assign difference_term = DerivativeSumW'(difference_rounded >>> DifferenceShift);
  assign feedforward_duty = duty_t'(s2_feedforward_product_q >> KffFracW);
  assign hold_now = sat_duty(int_t'(integral_q >>> AccFracW), s2_limits_q.u_min, s2_limits_q.u_max);

  // Hand-back offset, read from the state like the integrator
  acc_t bleed;
  logic signed [WideW-1:0] integral_base;
  logic signed [WideW-1:0] integral_true;
  acc_t offset_bled;

  assign bleed = offset_q >>> HandbackShift;
  assign integral_base = WideW'(integral_q) - WideW'(bleed);
  assign integral_true = WideW'(integral_q) - WideW'(offset_q);
  assign offset_bled = offset_q - bleed;

  logic s3_valid_q;
  update_kind_e s3_kind_q;
  logic s3_hold_stored_q;
  logic s3_bank_q;
  limits_t s3_limits_q;
  acc_t s3_proportional_q;
  acc_t s3_integral_step_q;
  logic signed [DerivativeSumW-1:0] s3_filter_term_q;
  logic signed [DerivativeSumW-1:0] s3_difference_term_q;
  duty_t s3_feedforward_duty_q;
  duty_t s3_hold_now_q;
  logic signed [WideW-1:0] s3_integral_base_q;
  logic signed [WideW-1:0] s3_integral_true_q;
  acc_t s3_offset_bled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_kind_q <= UPDATE_NORMAL;
      s3_hold_stored_q <= 1'b0;
      s3_bank_q <= 1'b0;
      s3_limits_q <= '0;
      s3_proportional_q <= '0;
      s3_integral_step_q <= '0;
      s3_filter_term_q <= '0;
      s3_difference_term_q <= '0;
      s3_feedforward_duty_q <= '0;
      s3_hold_now_q <= '0;
      s3_integral_base_q <= '0;
      s3_integral_true_q <= '0;
      s3_offset_bled_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_kind_q <= s2_kind_q;
        s3_hold_stored_q <= s2_hold_stored_q;
        s3_bank_q <= s2_bank_q;
        s3_limits_q <= s2_limits_q;
        s3_proportional_q <= proportional;
        s3_integral_step_q <= integral_step;
        s3_filter_term_q <= filter_term;
        s3_difference_term_q <= difference_term;
        s3_feedforward_duty_q <= feedforward_duty;
        s3_hold_now_q <= hold_now;
        s3_integral_base_q <= integral_base;
        s3_integral_true_q <= integral_true;
        s3_offset_bled_q <= offset_bled;
      end
    end
  end

  // Stage 3: sums and preload target
  logic signed [WideW-1:0] integral_sum;
  logic signed [DerivativeSumW-1:0] derivative_sum;
  duty_t target;
  duty_t held_duty;

  assign integral_sum = s3_integral_base_q + WideW'(s3_integral_step_q);
  assign derivative_sum = s3_filter_term_q + s3_difference_term_q;
  assign held_duty = s3_hold_stored_q ? u_hold_q : s3_hold_now_q;

  // Offset drop, when the bleed heads for a loop integrator I - O past a limit
  wide_int_t integral_true_int;
  logic offset_dropped;
  logic signed [WideW-1:0] integral_sum_unbled;

  assign integral_true_int = wide_int_t'(s3_integral_true_q >>> AccFracW);
  assign offset_dropped =
      (integral_true_int > wide_int_t'({1'b0, s3_limits_q.u_max}) && offset_q < 0) ||
      (integral_true_int < wide_int_t'({1'b0, s3_limits_q.u_min}) &&
       (offset_q >>> HandbackShift) > 0);
  assign integral_sum_unbled = WideW'(integral_q) + WideW'(s3_integral_step_q);

  always_comb begin
    unique case (s3_kind_q)
      UPDATE_EXIT, UPDATE_SWAP:
      target = sat_duty(int_t'({1'b0, u_prev_q}), s3_limits_q.u_min, s3_limits_q.u_max);
      UPDATE_START:
      target = sat_duty(int_t'(s3_feedforward_duty_q), s3_limits_q.u_min, s3_limits_q.u_max);
      default: target = '0;
    endcase
  end

  logic s4_valid_q;
  update_kind_e s4_kind_q;
  logic s4_bank_q;
  limits_t s4_limits_q;
  acc_t s4_proportional_q;
  acc_t s4_integral_step_q;
  logic signed [WideW-1:0] s4_integral_sum_q;
  logic signed [WideW-1:0] s4_integral_sum_unbled_q;
  logic s4_offset_dropped_q;
  logic signed [DerivativeSumW-1:0] s4_derivative_sum_q;
  duty_t s4_target_q;
  duty_t s4_held_duty_q;
  logic signed [WideW-1:0] s4_integral_base_q;
  logic signed [WideW-1:0] s4_integral_true_q;
  acc_t s4_offset_bled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_kind_q <= UPDATE_NORMAL;
      s4_bank_q <= 1'b0;
      s4_limits_q <= '0;
      s4_proportional_q <= '0;
      s4_integral_step_q <= '0;
      s4_integral_sum_q <= '0;
      s4_integral_sum_unbled_q <= '0;
      s4_offset_dropped_q <= 1'b0;
      s4_derivative_sum_q <= '0;
      s4_target_q <= '0;
      s4_held_duty_q <= '0;
      s4_integral_base_q <= '0;
      s4_integral_true_q <= '0;
      s4_offset_bled_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_kind_q <= s3_kind_q;
        s4_bank_q <= s3_bank_q;
        s4_limits_q <= s3_limits_q;
        s4_proportional_q <= s3_proportional_q;
        s4_integral_step_q <= s3_integral_step_q;
        s4_integral_sum_q <= integral_sum;
        s4_integral_sum_unbled_q <= integral_sum_unbled;
        s4_offset_dropped_q <= offset_dropped;
        s4_derivative_sum_q <= derivative_sum;
        s4_target_q <= target;
        s4_held_duty_q <= held_duty;
        s4_integral_base_q <= s3_integral_base_q;
        s4_integral_true_q <= s3_integral_true_q;
        s4_offset_bled_q <= s3_offset_bled_q;
      end
    end
  end

  // Stage 4: clamps and preload difference
  acc_t integral_new;
  logic signed [DerivW-1:0] derivative;
  logic signed [WideW-1:0] target_scaled;
  logic signed [WideW-1:0] preload_difference;

  logic signed [WideW-1:0] integral_sum_selected;
  acc_t integral_kept;

  assign integral_sum_selected = s4_offset_dropped_q ? s4_integral_sum_unbled_q : s4_integral_sum_q;
  assign integral_new = sat_integral(integral_sum_selected);
  assign integral_kept = s4_offset_dropped_q ? integral_q : sat_integral(s4_integral_base_q);
  assign target_scaled = WideW'($signed({1'b0, s4_target_q})) <<< AccFracW;
  assign preload_difference = target_scaled - WideW'(s4_proportional_q);

  always_comb begin
    if (s4_derivative_sum_q > DerivativeSumW'(DerivativeMax)) begin
      derivative = DerivativeMax;
    end else if (s4_derivative_sum_q < DerivativeSumW'(DerivativeMin)) begin
      derivative = DerivativeMin;
    end else begin
      derivative = DerivW'(s4_derivative_sum_q);
    end
  end

  logic s5_valid_q;
  update_kind_e s5_kind_q;
  logic s5_bank_q;
  limits_t s5_limits_q;
  acc_t s5_proportional_q;
  acc_t s5_integral_step_q;
  acc_t s5_integral_new_q;
  logic signed [DerivW-1:0] s5_derivative_q;
  logic signed [WideW-1:0] s5_preload_difference_q;
  duty_t s5_held_duty_q;
  acc_t s5_integral_kept_q;
  logic signed [WideW-1:0] s5_integral_true_q;
  acc_t s5_offset_bled_q;
  logic s5_offset_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_kind_q <= UPDATE_NORMAL;
      s5_bank_q <= 1'b0;
      s5_limits_q <= '0;
      s5_proportional_q <= '0;
      s5_integral_step_q <= '0;
      s5_integral_new_q <= '0;
      s5_derivative_q <= '0;
      s5_preload_difference_q <= '0;
      s5_held_duty_q <= '0;
      s5_integral_kept_q <= '0;
      s5_integral_true_q <= '0;
      s5_offset_bled_q <= '0;
      s5_offset_dropped_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_kind_q <= s4_kind_q;
        s5_bank_q <= s4_bank_q;
        s5_limits_q <= s4_limits_q;
        s5_proportional_q <= s4_proportional_q;
        s5_integral_step_q <= s4_integral_step_q;
        s5_integral_new_q <= integral_new;
        s5_derivative_q <= derivative;
        s5_preload_difference_q <= preload_difference;
        s5_held_duty_q <= s4_held_duty_q;
        s5_integral_kept_q <= integral_kept;
        s5_integral_true_q <= s4_integral_true_q;
        s5_offset_bled_q <= s4_offset_bled_q;
        s5_offset_dropped_q <= s4_offset_dropped_q;
      end
    end
  end

  // Stage 5: P + I, new and old
  acc_t pi_new;
  acc_t pi_old;
  acc_t integral_preload;

  assign pi_new = s5_proportional_q + s5_integral_new_q;
  assign pi_old = s5_proportional_q + s5_integral_kept_q;
  assign integral_preload = sat_integral(s5_preload_difference_q);

  logic s6_valid_q;
  update_kind_e s6_kind_q;
  logic s6_bank_q;
  limits_t s6_limits_q;
  acc_t s6_proportional_q;
  acc_t s6_integral_step_q;
  acc_t s6_integral_new_q;
  logic signed [DerivW-1:0] s6_derivative_q;
  acc_t s6_pi_new_q;
  acc_t s6_pi_old_q;
  acc_t s6_integral_preload_q;
  duty_t s6_held_duty_q;
  acc_t s6_integral_kept_q;
  logic signed [WideW-1:0] s6_integral_true_q;
  acc_t s6_offset_bled_q;
  logic s6_offset_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_kind_q <= UPDATE_NORMAL;
      s6_bank_q <= 1'b0;
      s6_limits_q <= '0;
      s6_proportional_q <= '0;
      s6_integral_step_q <= '0;
      s6_integral_new_q <= '0;
      s6_derivative_q <= '0;
      s6_pi_new_q <= '0;
      s6_pi_old_q <= '0;
      s6_integral_preload_q <= '0;
      s6_held_duty_q <= '0;
      s6_integral_kept_q <= '0;
      s6_integral_true_q <= '0;
      s6_offset_bled_q <= '0;
      s6_offset_dropped_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_kind_q <= s5_kind_q;
        s6_bank_q <= s5_bank_q;
        s6_limits_q <= s5_limits_q;
        s6_proportional_q <= s5_proportional_q;
        s6_integral_step_q <= s5_integral_step_q;
        s6_integral_new_q <= s5_integral_new_q;
        s6_derivative_q <= s5_derivative_q;
        s6_pi_new_q <= pi_new;
        s6_pi_old_q <= pi_old;
        s6_integral_preload_q <= integral_preload;
        s6_held_duty_q <= s5_held_duty_q;
        s6_integral_kept_q <= s5_integral_kept_q;
        s6_integral_true_q <= s5_integral_true_q;
        s6_offset_bled_q <= s5_offset_bled_q;
        s6_offset_dropped_q <= s5_offset_dropped_q;
      end
    end
  end

  // Stage 6: full sums
  acc_t derivative_aligned;
  acc_t sum_new;
  acc_t sum_old;
  acc_t sum_preload;

  assign derivative_aligned = acc_t'(s6_derivative_q) <<< DerivativeShift;
  assign sum_new = s6_pi_new_q + derivative_aligned;
  assign sum_old = s6_pi_old_q + derivative_aligned;
  assign sum_preload = s6_proportional_q + s6_integral_preload_q;

  // Offset that an exit or swap preload leaves in the integrator
  logic signed [WideW-1:0] offset_difference;

  assign offset_difference = WideW'(s6_integral_preload_q) - s6_integral_true_q;

  logic s7_valid_q;
  update_kind_e s7_kind_q;
  logic s7_bank_q;
  limits_t s7_limits_q;
  acc_t s7_integral_step_q;
  acc_t s7_integral_new_q;
  logic signed [DerivW-1:0] s7_derivative_q;
  acc_t s7_sum_new_q;
  acc_t s7_sum_old_q;
  acc_t s7_sum_preload_q;
  acc_t s7_integral_preload_q;
  duty_t s7_held_duty_q;
  acc_t s7_integral_kept_q;
  acc_t s7_offset_bled_q;
  logic s7_offset_dropped_q;
  logic signed [WideW-1:0] s7_offset_difference_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
      s7_kind_q <= UPDATE_NORMAL;
      s7_bank_q <= 1'b0;
      s7_limits_q <= '0;
      s7_integral_step_q <= '0;
      s7_integral_new_q <= '0;
      s7_derivative_q <= '0;
      s7_sum_new_q <= '0;
      s7_sum_old_q <= '0;
      s7_sum_preload_q <= '0;
      s7_integral_preload_q <= '0;
      s7_held_duty_q <= '0;
      s7_integral_kept_q <= '0;
      s7_offset_bled_q <= '0;
      s7_offset_dropped_q <= 1'b0;
      s7_offset_difference_q <= '0;
    end else begin
      s7_valid_q <= s6_valid_q;
      if (s6_valid_q) begin
        s7_kind_q <= s6_kind_q;
        s7_bank_q <= s6_bank_q;
        s7_limits_q <= s6_limits_q;
        s7_integral_step_q <= s6_integral_step_q;
        s7_integral_new_q <= s6_integral_new_q;
        s7_derivative_q <= s6_derivative_q;
        s7_sum_new_q <= sum_new;
        s7_sum_old_q <= sum_old;
        s7_sum_preload_q <= sum_preload;
        s7_integral_preload_q <= s6_integral_preload_q;
        s7_held_duty_q <= s6_held_duty_q;
        s7_integral_kept_q <= s6_integral_kept_q;
        s7_offset_bled_q <= s6_offset_bled_q;
        s7_offset_dropped_q <= s6_offset_dropped_q;
        s7_offset_difference_q <= offset_difference;
      end
    end
  end

  // Stage 7: conditional integration
  int_t sum_new_int;
  logic integral_frozen;
  logic preload;
  acc_t sum_final;
  acc_t integral_final;
  acc_t offset_final;

  assign sum_new_int = int_t'(s7_sum_new_q >>> AccFracW);
  assign integral_frozen =
      (sum_new_int > int_t'({1'b0, s7_limits_q.u_max}) && s7_integral_step_q > 0) ||
      (sum_new_int < int_t'({1'b0, s7_limits_q.u_min}) && s7_integral_step_q < 0);
  assign preload = s7_kind_q inside {UPDATE_EXIT, UPDATE_START, UPDATE_SWAP};

  always_comb begin
    if (preload) begin
      sum_final = s7_sum_preload_q;
      integral_final = s7_integral_preload_q;
    end else if (integral_frozen) begin
      sum_final = s7_sum_old_q;
      integral_final = s7_integral_kept_q;
    end else begin
      sum_final = s7_sum_new_q;
      integral_final = s7_integral_new_q;
    end

    unique case (s7_kind_q)
      UPDATE_EXIT: offset_final = sat_integral(s7_offset_difference_q);
      UPDATE_SWAP: offset_final = offset_q;
      UPDATE_START: offset_final = '0;
      default: offset_final = s7_offset_dropped_q ? '0 : s7_offset_bled_q;
    endcase
  end

  logic s8_valid_q;
  update_kind_e s8_kind_q;
  logic s8_bank_q;
  limits_t s8_limits_q;
  acc_t s8_sum_q;
  acc_t s8_integral_q;
  acc_t s8_offset_q;
  logic signed [DerivW-1:0] s8_derivative_q;
  duty_t s8_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
      s8_kind_q <= UPDATE_NORMAL;
      s8_bank_q <= 1'b0;
      s8_limits_q <= '0;
      s8_sum_q <= '0;
      s8_integral_q <= '0;
      s8_offset_q <= '0;
      s8_derivative_q <= '0;
      s8_held_duty_q <= '0;
    end else begin
      s8_valid_q <= s7_valid_q;
      if (s7_valid_q) begin
        s8_kind_q <= s7_kind_q;
        s8_bank_q <= s7_bank_q;
        s8_limits_q <= s7_limits_q;
        s8_sum_q <= sum_final;
        s8_integral_q <= integral_final;
        s8_offset_q <= offset_final;
        s8_derivative_q <= s7_derivative_q;
        s8_held_duty_q <= s7_held_duty_q;
      end
    end
  end

  // Stage 8: output limits and write-back
  int_t  sum_int;
  duty_t u;
  logic  sat_high;
  logic  sat_low;

  assign sum_int = int_t'(s8_sum_q >>> AccFracW);

  always_comb begin
    u = sat_duty(sum_int, s8_limits_q.u_min, s8_limits_q.u_max);
    sat_high = sum_int > int_t'({1'b0, s8_limits_q.u_max});
    sat_low = sum_int < int_t'({1'b0, s8_limits_q.u_min});
    if (s8_kind_q == UPDATE_STOPPED) begin
      u = '0;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end else if (s8_kind_q == UPDATE_HELD) begin
      u = s8_held_duty_q;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end
  end

  always_comb begin
    integral_d = integral_q;
    offset_d = offset_q;
    derivative_prev_d = derivative_prev_q;
    u_prev_d = u_prev_q;
    u_hold_d = u_hold_q;
    if (s8_valid_q) begin
      u_prev_d = u;
      unique case (s8_kind_q)
        UPDATE_STOPPED: begin
          integral_d = '0;
          offset_d = '0;
          derivative_prev_d = '0;
        end
        UPDATE_HELD: begin
          u_hold_d = s8_held_duty_q;
        end
        UPDATE_EXIT, UPDATE_START, UPDATE_SWAP: begin
          integral_d = s8_integral_q;
          offset_d = s8_offset_q;
          derivative_prev_d = '0;
        end
        default: begin
          integral_d = s8_integral_q;
          offset_d = s8_offset_q;
          derivative_prev_d = s8_derivative_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_q <= '0;
      offset_q <= '0;
      derivative_prev_q <= '0;
      x_prev_q <= '0;
      u_prev_q <= '0;
      u_hold_q <= '0;
      prev_held_q <= 1'b0;
      start_pending_q <= 1'b1;
      prev_bank_q <= 1'b0;
      prev_shift_q <= '0;
      hold_seen_q <= 1'b0;
    end else begin
      integral_q <= integral_d;
      offset_q <= offset_d;
      derivative_prev_q <= derivative_prev_d;
      x_prev_q <= x_prev_d;
      u_prev_q <= u_prev_d;
      u_hold_q <= u_hold_d;
      prev_held_q <= prev_held_d;
      start_pending_q <= start_pending_d;
      prev_bank_q <= prev_bank_d;
      prev_shift_q <= prev_shift_d;
      hold_seen_q <= hold_seen_d;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_valid_o <= 1'b0;
      duty_o       <= '0;
      status_o     <= '0;
    end else begin
      duty_valid_o <= s8_valid_q;
      if (s8_valid_q) begin
        duty_o   <= u;
        status_o <= '{duty: u, sat_high: sat_high, sat_low: sat_low, bank: s8_bank_q};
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
  limits_t limits_prev_q;
  logic    step_checked;
  duty_t   step_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_prev_q <= '0;
    end else if (s8_valid_q) begin
      limits_prev_q <= s8_limits_q;
    end
  end

  // A limit write between two updates lets a preload clamp u, and so can a held u_hold that
  // predates a write made during the hold, or inverted limits. We only check the step when the
  // limits match the previous update's and its u lies inside them.
  assign step_checked = (s8_kind_q == UPDATE_EXIT || s8_kind_q == UPDATE_SWAP) &&
      s8_limits_q == limits_prev_q &&
      u_prev_q >= s8_limits_q.u_min && u_prev_q <= s8_limits_q.u_max;
  assign step_size = u >= u_prev_q ? u - u_prev_q : u_prev_q - u;

  // Exact sums, to show that the 32-bit ones never wrap
  logic signed [WideW-1:0] pi_new_exact;
  logic signed [WideW-1:0] pi_old_exact;
  logic signed [WideW-1:0] sum_new_exact;
  logic signed [WideW-1:0] sum_old_exact;
  logic signed [WideW-1:0] sum_preload_exact;

  assign pi_new_exact = WideW'(s5_proportional_q) + WideW'(s5_integral_new_q);
  assign pi_old_exact = WideW'(s5_proportional_q) + WideW'(s5_integral_kept_q);
  assign sum_new_exact = WideW'(s6_pi_new_q) + WideW'(derivative_aligned);
  assign sum_old_exact = WideW'(s6_pi_old_q) + WideW'(derivative_aligned);
  assign sum_preload_exact = WideW'(s6_proportional_q) + WideW'(s6_integral_preload_q);

  logic signed [DerivativeSumW+1:0] derivative_sum_exact;
  assign derivative_sum_exact = (DerivativeSumW + 2)'(s3_filter_term_q)
      + (DerivativeSumW + 2)'(s3_difference_term_q);
`endif

  `BVR_ASSERT_INIT(a_latency_fits, CompLatency == PipelineStages + 1 && CompLatency < SampleSpacing)
  `BVR_ASSERT_KNOWN(a_x_valid_known, x_valid_i)
  `BVR_ASSERT_KNOWN(a_duty_valid_known, duty_valid_o)
  `BVR_ASSERT(a_x_known, x_valid_i |-> !$isunknown({x_data_i, run_i, hold_i, active_bank_i}))
  `BVR_ASSERT(a_duty_known, duty_valid_o |-> !$isunknown(duty_o))
  `BVR_ASSERT(a_integral_range, integral_q >= IntegralMin && integral_q <= IntegralMax)
  `BVR_ASSERT(a_integral_saturates,
              s4_valid_q |-> (integral_new < 0) == (integral_sum_selected < WideW'(0)))
  `BVR_ASSERT(a_derivative_sum_fits, s3_valid_q |->
              derivative_sum_exact == (DerivativeSumW + 2)'(derivative_sum))
  `BVR_ASSERT(a_derivative_saturates,
              s4_valid_q |-> (derivative < 0) == (s4_derivative_sum_q < DerivativeSumW'(0)))
  `BVR_ASSERT(a_duty_in_limits,
              s8_valid_q && s8_kind_q == UPDATE_NORMAL && s8_limits_q.u_min <= s8_limits_q.u_max
              |-> u >= s8_limits_q.u_min && u <= s8_limits_q.u_max)
  `BVR_ASSERT(a_offset_range, offset_q >= IntegralMin && offset_q <= IntegralMax)
  `BVR_ASSERT(a_integral_kept_saturates,
              s4_valid_q && !s4_offset_dropped_q
              |-> (integral_kept < 0) == (s4_integral_base_q < WideW'(0)))
  `BVR_ASSERT(a_offset_saturates, s7_valid_q && s7_kind_q == UPDATE_EXIT
              |-> (offset_final < 0) == (s7_offset_difference_q < WideW'(0)))
  `BVR_ASSERT(a_integral_sum_fits, s3_valid_q |-> integral_sum == WideW'(acc_t'(integral_sum)))
  `BVR_ASSERT(a_preload_no_clamp,
              s5_valid_q |-> integral_preload == acc_t'(s5_preload_difference_q))
  `BVR_ASSERT(a_pi_fits,
              s5_valid_q |-> pi_new_exact == WideW'(pi_new) && pi_old_exact == WideW'(pi_old))
  `BVR_ASSERT(a_sum_fits,
              s6_valid_q |-> sum_new_exact == WideW'(sum_new) && sum_old_exact == WideW'(sum_old))
  `BVR_ASSERT(a_shift_change_preloads,
              x_valid_i && run_i && gain_shift_q != prev_shift_q |-> entry_kind != UPDATE_NORMAL)
  `BVR_ASSERT(a_offset_drop_clears, s7_valid_q && s7_kind_q == UPDATE_NORMAL && s7_offset_dropped_q
              |-> offset_final == '0)
  `BVR_ASSERT(a_unbled_sum_fits,
              s3_valid_q |-> integral_sum_unbled == WideW'(acc_t'(integral_sum_unbled)))
  `BVR_ASSERT(a_preload_sum_fits, s6_valid_q |-> sum_preload_exact == WideW'(sum_preload))
  `BVR_ASSERT(a_preload_step, s8_valid_q && step_checked |-> step_size <= duty_t'(1))
  `BVR_ASSERT(a_latency, duty_valid_o == (since_entry_q == SinceW'(CompLatency - 1)))
  `BVR_ASSERT(a_x_spacing, x_valid_i |-> since_entry_q >= SinceW'(SampleSpacing - 1))

endmodule
