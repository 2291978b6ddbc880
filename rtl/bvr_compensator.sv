// PID compensator
//
// Runs one parallel PID update per decimated sample and hands the duty
// command u to the DPWM exactly 12 clocks after the sample strobe. The kind
// of update (stopped, held, exit, start, swap or normal) and the bank tag are
// fixed in the entry clock, then the arithmetic walks down a pipeline with at
// most one multiply or one wide add per stage. The integrator, derivative and
// output state is written back once at the end, long before the next sample.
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
  localparam int unsigned DiffW = DecW + 1;
  localparam int unsigned PropProdW = CoefW + 1 + DecW;
  localparam int unsigned DiffProdW = CoefW + 1 + DiffW;
  localparam int unsigned FiltProdW = CoefW + 1 + DerivW;
  localparam int unsigned FfProdW = VrefW + CoefW;
  localparam int unsigned DerivSumW = DiffProdW - (KdFracW - DerivFracW + 2) + 1;
  localparam int unsigned WideW = AccW + 2;
  localparam int unsigned OutDelay = CompLatency - 8;

  // Shifts between formats
  localparam int unsigned PropShift = AccFracW - KpFracW - 2;
  localparam int unsigned IntegShift = KiFracW + 2 - AccFracW;
  localparam int unsigned FiltShift = KfFracW;
  localparam int unsigned DiffShift = KdFracW + 2 - DerivFracW;
  localparam int unsigned DerivShift = AccFracW - DerivFracW;

  // Integrator clamp, plus or minus 2^30
  localparam acc_t IntegMax = acc_t'((64'sd1 <<< (AccW - 2)) - 1);
  localparam acc_t IntegMin = acc_t'(-(64'sd1 <<< (AccW - 2)));
  localparam logic signed [DerivW-1:0] DerivMax = {1'b0, {(DerivW - 1) {1'b1}}};
  localparam logic signed [DerivW-1:0] DerivMin = {1'b1, {(DerivW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    UPD_NORMAL  = 3'd0,
    UPD_STOPPED = 3'd1,
    UPD_HELD    = 3'd2,
    UPD_EXIT    = 3'd3,
    UPD_START   = 3'd4,
    UPD_SWAP    = 3'd5
  } update_kind_e;

  typedef logic signed [IntW-1:0] int_t;

  typedef struct packed {
    duty_t u_min;
    duty_t u_max;
  } limits_t;

  // Clamp to [lo, hi], upper bound checked first
  function automatic duty_t sat_duty(int_t value, duty_t lo, duty_t hi);
    int_t lo_ext;
    int_t hi_ext;
    lo_ext = int_t'({1'b0, lo});
    hi_ext = int_t'({1'b0, hi});
    if (value > hi_ext) begin
      return hi;
    end else if (value < lo_ext) begin
      return lo;
    end
    return duty_t'(value);
  endfunction

  function automatic acc_t sat_integ(logic signed [WideW-1:0] value);
    if (value > WideW'(IntegMax)) begin
      return IntegMax;
    end else if (value < WideW'(IntegMin)) begin
      return IntegMin;
    end
    return acc_t'(value);
  endfunction

  // Loop state
  acc_t integ_q, integ_d;
  logic signed [DerivW-1:0] deriv_prev_q, deriv_prev_d;
  dec_t x_prev_q, x_prev_d;
  duty_t u_prev_q, u_prev_d;
  duty_t u_hold_q, u_hold_d;
  logic prev_held_q, prev_held_d;
  logic start_pending_q, start_pending_d;
  logic prev_bank_q, prev_bank_d;
  logic hold_seen_q, hold_seen_d;

  // Entry decision
  update_kind_e entry_kind;

  always_comb begin
    if (!run_i) begin
      entry_kind = UPD_STOPPED;
    end else if (hold_i) begin
      entry_kind = UPD_HELD;
    end else if (prev_held_q || hold_seen_q) begin
      entry_kind = UPD_EXIT;
    end else if (start_pending_q) begin
      entry_kind = UPD_START;
    end else if (active_bank_i != prev_bank_q) begin
      entry_kind = UPD_SWAP;
    end else begin
      entry_kind = UPD_NORMAL;
    end
  end

  always_comb begin
    x_prev_d = x_prev_q;
    prev_held_d = prev_held_q;
    start_pending_d = start_pending_q;
    prev_bank_d = prev_bank_q;
    hold_seen_d = hold_seen_q | hold_i;
    if (x_valid_i) begin
      if (entry_kind != UPD_HELD) begin
        x_prev_d = x_data_i;
      end
      prev_held_d = entry_kind == UPD_HELD;
      start_pending_d = entry_kind == UPD_STOPPED;
      prev_bank_d = active_bank_i;
      hold_seen_d = 1'b0;
    end
  end

  // Entry registers
  logic s1_valid_q;
  update_kind_e s1_kind_q;
  logic s1_hold_stored_q;
  logic s1_bank_q;
  dec_t s1_x_q;
  logic signed [DiffW-1:0] s1_dx_q;
  pid_coef_t s1_coef_q;
  comp_cfg_t s1_cfg_q;
  vref_t s1_vref_q;

  logic signed [DiffW-1:0] entry_dx;
  assign entry_dx = DiffW'(x_data_i) - DiffW'(x_prev_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= UPD_NORMAL;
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
        s1_coef_q <= bank_coef_i[active_bank_i];
        s1_cfg_q <= cfg_i;
        s1_vref_q <= vref_i;
      end
    end
  end

  // Stage 1: products
  logic signed [PropProdW-1:0] prop_prod;
  logic signed [PropProdW-1:0] integ_prod;
  logic signed [DiffProdW-1:0] diff_prod;
  logic signed [FiltProdW-1:0] filt_prod;
  logic [FfProdW-1:0] ff_prod;

  assign prop_prod = PropProdW'($signed({1'b0, s1_coef_q.kp})) * PropProdW'(s1_x_q);
  assign integ_prod = PropProdW'($signed({1'b0, s1_coef_q.ki})) * PropProdW'(s1_x_q);
  assign diff_prod = DiffProdW'($signed({1'b0, s1_coef_q.kd})) * DiffProdW'(s1_dx_q);
  assign filt_prod = FiltProdW'($signed({1'b0, s1_coef_q.kf})) * FiltProdW'(deriv_prev_q);
  assign ff_prod = FfProdW'(s1_vref_q) * FfProdW'(s1_cfg_q.kff);

  logic s2_valid_q;
  update_kind_e s2_kind_q;
  logic s2_hold_stored_q;
  logic s2_bank_q;
  limits_t s2_limits_q;
  logic signed [PropProdW-1:0] s2_prop_prod_q;
  logic signed [PropProdW-1:0] s2_integ_prod_q;
  logic signed [DiffProdW-1:0] s2_diff_prod_q;
  logic signed [FiltProdW-1:0] s2_filt_prod_q;
  logic [FfProdW-1:0] s2_ff_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_kind_q <= UPD_NORMAL;
      s2_hold_stored_q <= 1'b0;
      s2_bank_q <= 1'b0;
      s2_limits_q <= '0;
      s2_prop_prod_q <= '0;
      s2_integ_prod_q <= '0;
      s2_diff_prod_q <= '0;
      s2_filt_prod_q <= '0;
      s2_ff_prod_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_kind_q <= s1_kind_q;
        s2_hold_stored_q <= s1_hold_stored_q;
        s2_bank_q <= s1_bank_q;
        s2_limits_q <= '{u_min: s1_cfg_q.u_min, u_max: s1_cfg_q.u_max};
        s2_prop_prod_q <= prop_prod;
        s2_integ_prod_q <= integ_prod;
        s2_diff_prod_q <= diff_prod;
        s2_filt_prod_q <= filt_prod;
        s2_ff_prod_q <= ff_prod;
      end
    end
  end

  // Stage 2: rounding and alignment
  acc_t prop;
  acc_t integ_step;
  logic signed [DerivSumW-1:0] filt_term;
  logic signed [DerivSumW-1:0] diff_term;
  duty_t ff_duty;
  duty_t hold_now;
  logic signed [FiltProdW-1:0] filt_rounded;
  logic signed [DiffProdW-1:0] diff_rounded;
  logic signed [PropProdW-1:0] integ_rounded;

  assign prop = acc_t'(s2_prop_prod_q) <<< PropShift;
  assign integ_rounded = s2_integ_prod_q + PropProdW'(1 <<< (IntegShift - 1));
  assign integ_step = acc_t'(integ_rounded) >>> IntegShift;
  assign filt_rounded = s2_filt_prod_q + FiltProdW'(1 <<< (FiltShift - 1));
  assign filt_term = DerivSumW'(filt_rounded >>> FiltShift);
  assign diff_rounded = s2_diff_prod_q + DiffProdW'(1 <<< (DiffShift - 1));
  assign diff_term = DerivSumW'(diff_rounded >>> DiffShift);
  assign ff_duty = duty_t'(s2_ff_prod_q >> KffFracW);
  assign hold_now = sat_duty(int_t'(integ_q >>> AccFracW), s2_limits_q.u_min, s2_limits_q.u_max);

  logic s3_valid_q;
  update_kind_e s3_kind_q;
  logic s3_hold_stored_q;
  logic s3_bank_q;
  limits_t s3_limits_q;
  acc_t s3_prop_q;
  acc_t s3_integ_step_q;
  logic signed [DerivSumW-1:0] s3_filt_term_q;
  logic signed [DerivSumW-1:0] s3_diff_term_q;
  duty_t s3_ff_duty_q;
  duty_t s3_hold_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_kind_q <= UPD_NORMAL;
      s3_hold_stored_q <= 1'b0;
      s3_bank_q <= 1'b0;
      s3_limits_q <= '0;
      s3_prop_q <= '0;
      s3_integ_step_q <= '0;
      s3_filt_term_q <= '0;
      s3_diff_term_q <= '0;
      s3_ff_duty_q <= '0;
      s3_hold_now_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_kind_q <= s2_kind_q;
        s3_hold_stored_q <= s2_hold_stored_q;
        s3_bank_q <= s2_bank_q;
        s3_limits_q <= s2_limits_q;
        s3_prop_q <= prop;
        s3_integ_step_q <= integ_step;
        s3_filt_term_q <= filt_term;
        s3_diff_term_q <= diff_term;
        s3_ff_duty_q <= ff_duty;
        s3_hold_now_q <= hold_now;
      end
    end
  end

  // Stage 3: sums and preload target
  logic signed [WideW-1:0] integ_sum;
  logic signed [DerivSumW-1:0] deriv_sum;
  duty_t target;
  duty_t held_duty;

  assign integ_sum = WideW'(integ_q) + WideW'(s3_integ_step_q);
  assign deriv_sum = s3_filt_term_q + s3_diff_term_q;
  assign held_duty = s3_hold_stored_q ? u_hold_q : s3_hold_now_q;

  always_comb begin
    unique case (s3_kind_q)
      UPD_EXIT, UPD_SWAP: target = u_prev_q;
      UPD_START: target = sat_duty(int_t'(s3_ff_duty_q), s3_limits_q.u_min, s3_limits_q.u_max);
      default:   target = '0;
    endcase
  end

  logic s4_valid_q;
  update_kind_e s4_kind_q;
  logic s4_bank_q;
  limits_t s4_limits_q;
  acc_t s4_prop_q;
  acc_t s4_integ_step_q;
  logic signed [WideW-1:0] s4_integ_sum_q;
  logic signed [DerivSumW-1:0] s4_deriv_sum_q;
  duty_t s4_target_q;
  duty_t s4_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_kind_q <= UPD_NORMAL;
      s4_bank_q <= 1'b0;
      s4_limits_q <= '0;
      s4_prop_q <= '0;
      s4_integ_step_q <= '0;
      s4_integ_sum_q <= '0;
      s4_deriv_sum_q <= '0;
      s4_target_q <= '0;
      s4_held_duty_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_kind_q <= s3_kind_q;
        s4_bank_q <= s3_bank_q;
        s4_limits_q <= s3_limits_q;
        s4_prop_q <= s3_prop_q;
        s4_integ_step_q <= s3_integ_step_q;
        s4_integ_sum_q <= integ_sum;
        s4_deriv_sum_q <= deriv_sum;
        s4_target_q <= target;
        s4_held_duty_q <= held_duty;
      end
    end
  end

  // Stage 4: clamps and preload difference
  acc_t integ_new;
  logic signed [DerivW-1:0] deriv;
  logic signed [WideW-1:0] preload_diff;

  assign integ_new = sat_integ(s4_integ_sum_q);
  assign preload_diff = (WideW'($signed({1'b0, s4_target_q})) <<< AccFracW) - WideW'(s4_prop_q);

  always_comb begin
    if (s4_deriv_sum_q > DerivSumW'(DerivMax)) begin
      deriv = DerivMax;
    end else if (s4_deriv_sum_q < DerivSumW'(DerivMin)) begin
      deriv = DerivMin;
    end else begin
      deriv = DerivW'(s4_deriv_sum_q);
    end
  end

  logic s5_valid_q;
  update_kind_e s5_kind_q;
  logic s5_bank_q;
  limits_t s5_limits_q;
  acc_t s5_prop_q;
  acc_t s5_integ_step_q;
  acc_t s5_integ_new_q;
  logic signed [DerivW-1:0] s5_deriv_q;
  logic signed [WideW-1:0] s5_preload_diff_q;
  duty_t s5_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_kind_q <= UPD_NORMAL;
      s5_bank_q <= 1'b0;
      s5_limits_q <= '0;
      s5_prop_q <= '0;
      s5_integ_step_q <= '0;
      s5_integ_new_q <= '0;
      s5_deriv_q <= '0;
      s5_preload_diff_q <= '0;
      s5_held_duty_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_kind_q <= s4_kind_q;
        s5_bank_q <= s4_bank_q;
        s5_limits_q <= s4_limits_q;
        s5_prop_q <= s4_prop_q;
        s5_integ_step_q <= s4_integ_step_q;
        s5_integ_new_q <= integ_new;
        s5_deriv_q <= deriv;
        s5_preload_diff_q <= preload_diff;
        s5_held_duty_q <= s4_held_duty_q;
      end
    end
  end

  // Stage 5: P + I, new and old
  acc_t pi_new;
  acc_t pi_old;
  acc_t integ_preload;

  assign pi_new = s5_prop_q + s5_integ_new_q;
  assign pi_old = s5_prop_q + integ_q;
  assign integ_preload = sat_integ(s5_preload_diff_q);

  logic s6_valid_q;
  update_kind_e s6_kind_q;
  logic s6_bank_q;
  limits_t s6_limits_q;
  acc_t s6_prop_q;
  acc_t s6_integ_step_q;
  acc_t s6_integ_new_q;
  logic signed [DerivW-1:0] s6_deriv_q;
  acc_t s6_pi_new_q;
  acc_t s6_pi_old_q;
  acc_t s6_integ_preload_q;
  duty_t s6_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_kind_q <= UPD_NORMAL;
      s6_bank_q <= 1'b0;
      s6_limits_q <= '0;
      s6_prop_q <= '0;
      s6_integ_step_q <= '0;
      s6_integ_new_q <= '0;
      s6_deriv_q <= '0;
      s6_pi_new_q <= '0;
      s6_pi_old_q <= '0;
      s6_integ_preload_q <= '0;
      s6_held_duty_q <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_kind_q <= s5_kind_q;
        s6_bank_q <= s5_bank_q;
        s6_limits_q <= s5_limits_q;
        s6_prop_q <= s5_prop_q;
        s6_integ_step_q <= s5_integ_step_q;
        s6_integ_new_q <= s5_integ_new_q;
        s6_deriv_q <= s5_deriv_q;
        s6_pi_new_q <= pi_new;
        s6_pi_old_q <= pi_old;
        s6_integ_preload_q <= integ_preload;
        s6_held_duty_q <= s5_held_duty_q;
      end
    end
  end

  // Stage 6: full sums
  acc_t deriv_aligned;
  acc_t sum_new;
  acc_t sum_old;
  acc_t sum_preload;

  assign deriv_aligned = acc_t'(s6_deriv_q) <<< DerivShift;
  assign sum_new = s6_pi_new_q + deriv_aligned;
  assign sum_old = s6_pi_old_q + deriv_aligned;
  assign sum_preload = s6_prop_q + s6_integ_preload_q;

  logic s7_valid_q;
  update_kind_e s7_kind_q;
  logic s7_bank_q;
  limits_t s7_limits_q;
  acc_t s7_integ_step_q;
  acc_t s7_integ_new_q;
  logic signed [DerivW-1:0] s7_deriv_q;
  acc_t s7_sum_new_q;
  acc_t s7_sum_old_q;
  acc_t s7_sum_preload_q;
  acc_t s7_integ_preload_q;
  duty_t s7_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
      s7_kind_q <= UPD_NORMAL;
      s7_bank_q <= 1'b0;
      s7_limits_q <= '0;
      s7_integ_step_q <= '0;
      s7_integ_new_q <= '0;
      s7_deriv_q <= '0;
      s7_sum_new_q <= '0;
      s7_sum_old_q <= '0;
      s7_sum_preload_q <= '0;
      s7_integ_preload_q <= '0;
      s7_held_duty_q <= '0;
    end else begin
      s7_valid_q <= s6_valid_q;
      if (s6_valid_q) begin
        s7_kind_q <= s6_kind_q;
        s7_bank_q <= s6_bank_q;
        s7_limits_q <= s6_limits_q;
        s7_integ_step_q <= s6_integ_step_q;
        s7_integ_new_q <= s6_integ_new_q;
        s7_deriv_q <= s6_deriv_q;
        s7_sum_new_q <= sum_new;
        s7_sum_old_q <= sum_old;
        s7_sum_preload_q <= sum_preload;
        s7_integ_preload_q <= s6_integ_preload_q;
        s7_held_duty_q <= s6_held_duty_q;
      end
    end
  end

  // Stage 7: conditional integration
  int_t sum_new_int;
  logic integ_frozen;
  logic preload;
  acc_t sum_final;
  acc_t integ_final;

  assign sum_new_int = int_t'(s7_sum_new_q >>> AccFracW);
  assign integ_frozen =
      (sum_new_int > int_t'({1'b0, s7_limits_q.u_max}) && s7_integ_step_q > 0) ||
      (sum_new_int < int_t'({1'b0, s7_limits_q.u_min}) && s7_integ_step_q < 0);
  assign preload = s7_kind_q inside {UPD_EXIT, UPD_START, UPD_SWAP};

  always_comb begin
    if (preload) begin
      sum_final   = s7_sum_preload_q;
      integ_final = s7_integ_preload_q;
    end else if (integ_frozen) begin
      sum_final   = s7_sum_old_q;
      integ_final = integ_q;
    end else begin
      sum_final   = s7_sum_new_q;
      integ_final = s7_integ_new_q;
    end
  end

  logic s8_valid_q;
  update_kind_e s8_kind_q;
  logic s8_bank_q;
  limits_t s8_limits_q;
  acc_t s8_sum_q;
  acc_t s8_integ_q;
  logic signed [DerivW-1:0] s8_deriv_q;
  duty_t s8_held_duty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
      s8_kind_q <= UPD_NORMAL;
      s8_bank_q <= 1'b0;
      s8_limits_q <= '0;
      s8_sum_q <= '0;
      s8_integ_q <= '0;
      s8_deriv_q <= '0;
      s8_held_duty_q <= '0;
    end else begin
      s8_valid_q <= s7_valid_q;
      if (s7_valid_q) begin
        s8_kind_q <= s7_kind_q;
        s8_bank_q <= s7_bank_q;
        s8_limits_q <= s7_limits_q;
        s8_sum_q <= sum_final;
        s8_integ_q <= integ_final;
        s8_deriv_q <= s7_deriv_q;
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
    if (s8_kind_q == UPD_STOPPED) begin
      u = '0;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end else if (s8_kind_q == UPD_HELD) begin
      u = s8_held_duty_q;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end
  end

  always_comb begin
    integ_d = integ_q;
    deriv_prev_d = deriv_prev_q;
    u_prev_d = u_prev_q;
    u_hold_d = u_hold_q;
    if (s8_valid_q) begin
      u_prev_d = u;
      unique case (s8_kind_q)
        UPD_STOPPED: begin
          integ_d = '0;
          deriv_prev_d = '0;
        end
        UPD_HELD: begin
          u_hold_d = s8_held_duty_q;
        end
        UPD_EXIT, UPD_START, UPD_SWAP: begin
          integ_d = s8_integ_q;
          deriv_prev_d = '0;
        end
        default: begin
          integ_d = s8_integ_q;
          deriv_prev_d = s8_deriv_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      deriv_prev_q <= '0;
      x_prev_q <= '0;
      u_prev_q <= '0;
      u_hold_q <= '0;
      prev_held_q <= 1'b0;
      start_pending_q <= 1'b1;
      prev_bank_q <= 1'b0;
      hold_seen_q <= 1'b0;
    end else begin
      integ_q <= integ_d;
      deriv_prev_q <= deriv_prev_d;
      x_prev_q <= x_prev_d;
      u_prev_q <= u_prev_d;
      u_hold_q <= u_hold_d;
      prev_held_q <= prev_held_d;
      start_pending_q <= start_pending_d;
      prev_bank_q <= prev_bank_d;
      hold_seen_q <= hold_seen_d;
    end
  end

  // Delay line, its last register drives the outputs
  logic [OutDelay-1:0] out_valid_q;
  duty_t [OutDelay-1:0] out_duty_q;
  comp_status_t [OutDelay-1:0] out_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= '0;
      out_duty_q   <= '0;
      out_status_q <= '0;
    end else begin
      out_valid_q[0] <= s8_valid_q;
      if (s8_valid_q) begin
        out_duty_q[0]   <= u;
        out_status_q[0] <= '{duty: u, sat_high: sat_high, sat_low: sat_low, bank: s8_bank_q};
      end
      for (int stage = 1; stage < OutDelay; stage++) begin
        out_valid_q[stage] <= out_valid_q[stage-1];
        if (out_valid_q[stage-1]) begin
          out_duty_q[stage]   <= out_duty_q[stage-1];
          out_status_q[stage] <= out_status_q[stage-1];
        end
      end
    end
  end

  assign duty_valid_o = out_valid_q[OutDelay-1];
  assign duty_o = out_duty_q[OutDelay-1];
  assign status_o = out_status_q[OutDelay-1];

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

  // Exact sums, to show that the 32-bit ones never wrap
  logic signed [WideW-1:0] pi_new_exact;
  logic signed [WideW-1:0] pi_old_exact;
  logic signed [WideW-1:0] sum_new_exact;
  logic signed [WideW-1:0] sum_old_exact;
  logic signed [WideW-1:0] sum_preload_exact;

  assign pi_new_exact = WideW'(s5_prop_q) + WideW'(s5_integ_new_q);
  assign pi_old_exact = WideW'(s5_prop_q) + WideW'(integ_q);
  assign sum_new_exact = WideW'(s6_pi_new_q) + WideW'(deriv_aligned);
  assign sum_old_exact = WideW'(s6_pi_old_q) + WideW'(deriv_aligned);
  assign sum_preload_exact = WideW'(s6_prop_q) + WideW'(s6_integ_preload_q);
`endif

  `BVR_ASSERT_INIT(a_latency_fits, CompLatency > 8 && CompLatency < SampleSpacing)
  `BVR_ASSERT_KNOWN(a_x_valid_known, x_valid_i)
  `BVR_ASSERT_KNOWN(a_duty_valid_known, duty_valid_o)
  `BVR_ASSERT(a_x_known, x_valid_i |-> !$isunknown({x_data_i, run_i, hold_i, active_bank_i}))
  `BVR_ASSERT(a_duty_known, duty_valid_o |-> !$isunknown(duty_o))
  `BVR_ASSERT(a_integ_range, integ_q >= IntegMin && integ_q <= IntegMax)
  `BVR_ASSERT(a_integ_sum_fits, s3_valid_q |-> integ_sum == WideW'(acc_t'(integ_sum)))
  `BVR_ASSERT(a_preload_no_clamp, s5_valid_q |-> integ_preload == acc_t'(s5_preload_diff_q))
  `BVR_ASSERT(a_pi_fits,
              s5_valid_q |-> pi_new_exact == WideW'(pi_new) && pi_old_exact == WideW'(pi_old))
  `BVR_ASSERT(a_sum_fits,
              s6_valid_q |-> sum_new_exact == WideW'(sum_new) && sum_old_exact == WideW'(sum_old))
  `BVR_ASSERT(a_preload_sum_fits, s6_valid_q |-> sum_preload_exact == WideW'(sum_preload))
  `BVR_ASSERT(
      a_preload_step,
      s8_valid_q && (s8_kind_q == UPD_EXIT || s8_kind_q == UPD_SWAP) |-> (u >= u_prev_q ? u - u_prev_q : u_prev_q - u) <= duty_t'(1))
  `BVR_ASSERT(a_latency, duty_valid_o == (since_entry_q == SinceW'(CompLatency - 1)))
  `BVR_ASSERT(a_x_spacing, x_valid_i |-> since_entry_q >= SinceW'(SampleSpacing - 1))

endmodule
