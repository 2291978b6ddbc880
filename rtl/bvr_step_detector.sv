// Load-step detector. Each raw error sample has the predicted response to
// reference motion removed (the delayed reference minus a first-order lag of
// it), and the result feeds a moving sum S_M whose difference over D samples
// is d. Thresholds on d give step, release, relock and return flags, and runs
// of step or release samples give the confirmed events for the sequencer.
module bvr_step_detector
  import bvr_pkg::*;
(
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  detect_cfg_t    cfg_i,
    input  logic           raw_valid_i,
    input  err_t           raw_data_i,
    input  vref_t          vref_i,
    input  logic           armed_i,
    output logic           d_valid_o,
    output detect_t        d_o,
    output logic           sample_valid_o,
    output detect_sample_t sample_o,
    output detect_status_t status_o
);

  `include "bvr_assert.svh"

  // Widths and limits
  localparam int unsigned MaxTaps = 8;
  localparam int unsigned HistoryIdxW = $clog2(MaxTaps);
  localparam int unsigned LagFracW = 8;
  localparam int unsigned LagW = VrefW + LagFracW;
  localparam int unsigned LagDiffW = LagW + 1;
  localparam int unsigned PredictW = LagDiffW + 1;
  localparam int unsigned ResponseW = PredictW - LagFracW;
  localparam int unsigned XW = 12;
  localparam int unsigned XDiffW = ResponseW + 1;
  localparam int unsigned SumCalcW = DetectSumW + 1;
  localparam int unsigned CompareW = DetectW + 1;
  localparam int unsigned SlopeCalcW = DetectSlopeW + 1;
  localparam int unsigned RunW = 4;
  localparam int unsigned FillW = 5;
  localparam int unsigned SlopeShift = 3;

  typedef logic [LagW-1:0] lag_t;
  typedef logic signed [LagDiffW-1:0] lag_diff_t;
  typedef logic signed [PredictW-1:0] predict_t;
  typedef logic signed [ResponseW-1:0] response_t;
  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [XDiffW-1:0] x_diff_t;
  typedef logic signed [SumCalcW-1:0] sum_calc_t;
  typedef logic signed [CompareW-1:0] compare_t;
  typedef logic signed [SlopeCalcW-1:0] slope_calc_t;
  typedef logic [RunW-1:0] run_t;
  typedef logic [FillW-1:0] fill_t;
  typedef logic [HistoryIdxW-1:0] history_idx_t;

  localparam x_t XMax = x_t'((1 << (XW - 1)) - 1);
  localparam x_t XMin = x_t'(-(1 << (XW - 1)));
  localparam detect_t DetectMax = detect_t'((1 << (DetectW - 1)) - 1);
  localparam detect_t DetectMin = detect_t'(-(1 << (DetectW - 1)));
  localparam predict_t PredictRound = predict_t'(1 << (LagFracW - 1));
  localparam run_t RunMax = '1;
  localparam fill_t FillMax = '1;

  // Window and delay clamped into 1 to 8, kept as 0 to 7
  function automatic history_idx_t clamp_taps(window_t value);
    if (value == '0) return '0;
    if (value > window_t'(MaxTaps)) return history_idx_t'(MaxTaps - 1);
    return history_idx_t'(value - window_t'(1));
  endfunction

  function automatic run_t run_next(run_t run, logic hit);
    if (!hit) return '0;
    if (run == RunMax) return run;
    return run + run_t'(1);
  endfunction

  // Stage 1, reference delay and lag difference
  vref_t [MaxTaps-2:0] ref_history_q;
  vref_t delayed_ref;
  lag_t lag_q, lag_d;
  logic s1_valid_q;
  err_t s1_err_q;
  lag_diff_t s1_diff_q;
  logic s1_restart_q;
  detect_cfg_t cfg_q;
  history_idx_t window_q, window_d;
  history_idx_t delay_q, delay_d;

  // Stage 2, lag update and predicted response
  logic s2_valid_q;
  err_t s2_err_q;
  predict_t s2_predict_q;
  logic s2_restart_q;
  lag_diff_t lag_step;

  // Stage 3, predicted response removed
  logic s3_valid_q;
  x_t s3_x_q;
  logic s3_restart_q;
  response_t response;
  x_diff_t x_diff;

  // Stage 4, moving sum
  x_t [MaxTaps-1:0] x_history_q;
  sum_t sum_q;
  logic s4_valid_q;
  logic s4_restart_q;
  logic s4_fill_q;
  fill_t fill_q;
  fill_t fill_next;
  sum_calc_t sum_next;

  // Stage 5, difference over D samples
  sum_t [MaxTaps-1:0] sum_history_q;
  sum_t past_q;
  sum_t past;
  sum_calc_t d_raw;
  logic d_valid_q;
  detect_t d_q, d_next;
  logic s5_fill_q;
  logic s5_restart_q;
  logic filled_q;

  // Stage 6, classification, runs and slope
  run_t step_run_q, step_run_d;
  run_t release_run_q, release_run_d;
  slope_t slope_q, slope_d;
  logic sample_valid_q;
  detect_sample_t sample_q, sample_d;
  compare_t d_wide;
  compare_t d_negated;
  logic step_hit;
  logic release_hit;
  run_t confirm_run;
  logic step_event;
  logic release_event;
  slope_t slope_decay;
  slope_calc_t slope_sum;

  // Stage 1
  always_comb begin
    delayed_ref = vref_i;
    if (cfg_i.predict_latency != '0) begin
      delayed_ref = ref_history_q[cfg_i.predict_latency-latency_t'(1)];
    end
    window_d = clamp_taps(cfg_i.window);
    delay_d  = clamp_taps(cfg_i.delay);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_history_q <= '0;
      s1_valid_q    <= 1'b0;
      s1_err_q      <= '0;
      s1_diff_q     <= '0;
      s1_restart_q  <= 1'b0;
      cfg_q         <= CfgDefault.detect;
      window_q      <= '0;
      delay_q       <= '0;
    end else begin
      s1_valid_q <= raw_valid_i;
      if (raw_valid_i) begin
        ref_history_q <= {ref_history_q[MaxTaps-3:0], vref_i};
        s1_err_q <= raw_data_i;
        s1_diff_q <= lag_diff_t'({1'b0, delayed_ref, LagFracW'(0)}) - lag_diff_t'({1'b0, lag_q});
        s1_restart_q <= window_d != window_q || delay_d != delay_q;
        cfg_q <= cfg_i;
        window_q <= window_d;
        delay_q <= delay_d;
      end
    end
  end

  // Stage 2. rd <<< 8 - lag[n] equals the old difference less the lag step, so the prediction
  // runs beside the lag update instead of behind it.
  assign lag_step = s1_diff_q >>> cfg_q.predict_shift;
  assign lag_d = s1_valid_q ? lag_t'(lag_diff_t'({1'b0, lag_q}) + lag_step) : lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q        <= '0;
      s2_valid_q   <= 1'b0;
      s2_err_q     <= '0;
      s2_predict_q <= '0;
      s2_restart_q <= 1'b0;
    end else begin
      lag_q      <= lag_d;
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_err_q     <= s1_err_q;
        s2_predict_q <= predict_t'(s1_diff_q) - predict_t'(lag_step) + PredictRound;
        s2_restart_q <= s1_restart_q;
      end
    end
  end

  // Stage 3
  always_comb begin
    response = cfg_q.predict_en ? response_t'(s2_predict_q >>> LagFracW) : '0;
    x_diff   = x_diff_t'(s2_err_q) - x_diff_t'(response);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_x_q       <= '0;
      s3_restart_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        if (x_diff > x_diff_t'(XMax)) begin
          s3_x_q <= XMax;
        end else if (x_diff < x_diff_t'(XMin)) begin
          s3_x_q <= XMin;
        end else begin
          s3_x_q <= x_t'(x_diff);
        end
        s3_restart_q <= s2_restart_q;
      end
    end
  end

  // Stage 4
  always_comb begin
    if (s3_restart_q) begin
      sum_next  = sum_calc_t'(s3_x_q);
      fill_next = fill_t'(1);
    end else begin
      sum_next  = sum_calc_t'(sum_q) + sum_calc_t'(s3_x_q) - sum_calc_t'(x_history_q[window_q]);
      fill_next = (fill_q == FillMax) ? fill_q : fill_q + fill_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_history_q  <= '0;
      sum_q        <= '0;
      fill_q       <= '0;
      s4_valid_q   <= 1'b0;
      s4_restart_q <= 1'b0;
      s4_fill_q    <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        // x_history_q[i] holds x[n-1-i] once this sample is in
        if (s3_restart_q) begin
          x_history_q <= {{(MaxTaps - 1) {x_t'(0)}}, s3_x_q};
        end else begin
          x_history_q <= {x_history_q[MaxTaps-2:0], s3_x_q};
        end
        sum_q        <= sum_t'(sum_next);
        fill_q       <= fill_next;
        s4_restart_q <= s3_restart_q;
        s4_fill_q    <= fill_next <= fill_t'(window_q) + fill_t'(delay_q) + fill_t'(2);
      end
    end
  end

  // Stage 5
  always_comb begin
    past  = s4_restart_q ? '0 : sum_history_q[delay_q];
    d_raw = sum_calc_t'(sum_q) - sum_calc_t'(past);
    if (s4_fill_q) begin
      d_next = '0;
    end else if (d_raw > sum_calc_t'(DetectMax)) begin
      d_next = DetectMax;
    end else if (d_raw < sum_calc_t'(DetectMin)) begin
      d_next = DetectMin;
    end else begin
      d_next = detect_t'(d_raw);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_history_q <= '0;
      past_q        <= '0;
      d_valid_q     <= 1'b0;
      d_q           <= '0;
      s5_fill_q     <= 1'b0;
      s5_restart_q  <= 1'b0;
      filled_q      <= 1'b0;
    end else begin
      d_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        if (s4_restart_q) begin
          sum_history_q <= {{(MaxTaps - 1) {sum_t'(0)}}, sum_q};
        end else begin
          sum_history_q <= {sum_history_q[MaxTaps-2:0], sum_q};
        end
        past_q       <= past;
        d_q          <= d_next;
        s5_fill_q    <= s4_fill_q;
        s5_restart_q <= s4_restart_q;
        filled_q     <= !s4_fill_q;
      end
    end
  end

  // Stage 6
  always_comb begin
    d_wide        = compare_t'(d_q);
    d_negated     = -d_wide;
    step_hit      = !s5_fill_q && d_wide >= compare_t'({1'b0, cfg_q.step_level});
    release_hit   = !s5_fill_q && d_negated >= compare_t'({1'b0, cfg_q.release_level});

    step_run_d    = step_run_q;
    release_run_d = release_run_q;
    if (!armed_i) begin
      step_run_d = '0;
      release_run_d = '0;
    end else if (d_valid_q) begin
      step_run_d = run_next(step_run_q, step_hit);
      release_run_d = run_next(release_run_q, release_hit);
    end

    slope_decay = slope_q >>> SlopeShift;
    slope_sum = slope_calc_t'(slope_q) - slope_calc_t'(slope_decay) + slope_calc_t'(d_q);
    slope_d = slope_q;
    if (d_valid_q) begin
      if (s5_restart_q) begin
        slope_d = '0;
      end else if (!s5_fill_q && !step_hit) begin
        slope_d = slope_t'(slope_sum);
      end
    end

    confirm_run = run_t'(cfg_q.confirm) + run_t'(1);
    step_event = armed_i && step_hit && step_run_d == confirm_run;
    release_event = armed_i && release_hit && release_run_d == confirm_run;

    sample_d = '{
        step_event: step_event,
        release_event: release_event,
        relock: !s5_fill_q && d_wide >= compare_t'({1'b0, cfg_q.relock_step_level}),
        step_return: d_wide < compare_t'({1'b0, cfg_q.step_exit_level}),
        release_return: d_negated < compare_t'({1'b0, cfg_q.release_exit_level}),
        sum: sum_q,
        past: past_q,
        slope: slope_d
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_run_q     <= '0;
      release_run_q  <= '0;
      slope_q        <= '0;
      sample_valid_q <= 1'b0;
      sample_q       <= '0;
    end else begin
      step_run_q     <= step_run_d;
      release_run_q  <= release_run_d;
      slope_q        <= slope_d;
      sample_valid_q <= d_valid_q;
      if (d_valid_q) begin
        sample_q <= sample_d;
      end
    end
  end

  assign d_valid_o = d_valid_q;
  assign d_o = d_q;
  assign sample_valid_o = sample_valid_q;
  assign sample_o = sample_q;
  assign status_o = '{d: d_q, filled: filled_q};

  // Taps and latency are used from cfg_i in the strobe clock
  logic unused_cfg;
  assign unused_cfg = ^{cfg_q.window, cfg_q.delay, cfg_q.predict_latency};

  // Checks
  `BVR_ASSERT(a_lag_in_range, s1_valid_q |-> lag_diff_t'({1'b0, lag_q}) + lag_step >= 0)
  `BVR_ASSERT(a_sum_no_wrap, s3_valid_q |-> sum_next == sum_calc_t'(sum_t'(sum_next)))
  `BVR_ASSERT(a_slope_no_wrap,
              d_valid_q && !s5_fill_q && !step_hit |-> slope_sum == slope_calc_t'(slope_d))
  `BVR_ASSERT(a_difference_saturates,
              s4_valid_q && !s4_fill_q |-> (d_next < 0) == (d_raw < sum_calc_t'(0)))
  `BVR_ASSERT(a_fill_saturates, s3_valid_q && !s3_restart_q |-> fill_next >= fill_q)
  `BVR_ASSERT(a_step_run_saturates,
              armed_i && d_valid_q && step_hit && step_run_q == RunMax |-> step_run_d == RunMax)
  `BVR_ASSERT(a_release_run_saturates,
              armed_i && d_valid_q && release_hit && release_run_q == RunMax
              |-> release_run_d == RunMax)
  `BVR_ASSERT(a_fill_quiet, d_valid_o && !status_o.filled |-> d_o == '0)
  `BVR_ASSERT(a_one_event, sample_valid_o |-> !(sample_o.step_event && sample_o.release_event))
  `BVR_ASSERT(a_sample_after_d, sample_valid_o |-> $past(d_valid_o))
  `BVR_ASSERT(a_d_latency, raw_valid_i |-> ##5 d_valid_o)
  `BVR_ASSERT_KNOWN(a_outputs_known, {d_valid_o, sample_valid_o})
  `BVR_ASSERT_KNOWN(a_data_known, {d_o, sample_o, status_o})

endmodule
