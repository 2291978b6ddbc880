// Current balance. At every cycle start we snapshot the latest current code
// of each active phase and sum them, and in ON a pass then moves every trim
// accumulator by its share error w_k*S - W*I_k minus the mean of the
// accumulators. One datapath serves the phases in turn, one phase per clock,
// and writes each accumulator in place while the trim register holds, so all
// trims still move together when the last phase is written. A clear or a
// count change cancels the pass in flight, which keeps the accumulators
// steady for the whole pass and lets the mean be summed serially too. Each
// trim also carries a proportional share term, which holds the phases
// together within a few cycles where the integral step needs hundreds. A pass
// whose last cycle had a fast mode writes it as zero, because the samples of
// such a cycle show what STEP or RELEASE did, not the balance.
module bvr_current_balance
  import bvr_pkg::*;
(
    input  logic            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  balance_cfg_t    cfg_i,
    input  seq_state_e      seq_state_i,
    input  logic            cycle_start_i,
    input  phase_mask_t     isense_valid_i,
    input  isense_array_t   isense_data_i,
    input  phase_mask_t     driven_i,
    input  phase_count_t    active_count_i,
    input  logic            dropping_i,
    input  logic            freeze_i,
    output isense_array_t   isense_latest_o,
    output isense_sum_t     total_o,
    output logic            total_valid_o,
    output trim_array_t     trims_o,
    output balance_status_t status_o
);

  `include "bvr_assert.svh"

  localparam int unsigned NumPairs = NumPhases / 2;
  localparam int unsigned NumQuads = NumPhases / 4;
  localparam int unsigned PhaseIndexW = $clog2(NumPhases);

  // Pass schedule, in clocks after the cycle start
  localparam int unsigned StepW = 5;
  localparam int unsigned StepPair = 1;
  localparam int unsigned StepQuad = 2;
  localparam int unsigned StepTotal = 3;
  localparam int unsigned StepTotalValid = 4;
  localparam int unsigned StepLeaveTerm = 4;
  localparam int unsigned StepEmptyTerm = 5;
  localparam int unsigned StepMeanFirst = 1;
  localparam int unsigned StepMeanMultiply = StepMeanFirst + NumPhases;
  localparam int unsigned StepErrorFirst = StepMeanMultiply;
  localparam int unsigned StepShiftFirst = StepErrorFirst + 1;
  localparam int unsigned StepWriteFirst = StepShiftFirst + 1;
  localparam int unsigned StepWriteLast = StepWriteFirst + NumPhases - 1;

  // Accumulator format, duty LSB with 22 fraction bits
  localparam int unsigned TrimAccW = 32;
  localparam int unsigned TrimFracW = TrimAccW - TrimW;
  localparam int unsigned TrimLimitW = TrimW - 1;

  // Share weights, 8 for a full share
  localparam int unsigned WeightW = 4;
  localparam int unsigned FullWeight = 8;
  localparam int unsigned FullWeightShift = 3;
  localparam int unsigned TotalWeightW = 7;
  localparam int unsigned ProductW = TotalWeightW + IsenseW;
  localparam int unsigned ShareErrW = ProductW + 1;
  localparam int unsigned UnseenNegativeCode = 8;

  // Mean removal, top 16 bits of the sum times round(2^15 / N)
  localparam int unsigned AccSumW = TrimAccW + 3;
  localparam int unsigned MeanDropW = 19;
  localparam int unsigned MeanTopW = AccSumW - MeanDropW;
  localparam int unsigned MeanW = MeanTopW + RecipW + 1;
  localparam int unsigned MeanShift = 4;

  // Increment shift, boosted by four places for the leaving phase
  localparam int unsigned BaseShift = 15;
  localparam int unsigned BoostShift = 4;
  localparam int unsigned DeltaW = TrimAccW + 4;
  localparam int unsigned SumW = DeltaW + 1;

  // Share term, 2 (S / N - I_k) duty LSB, rounded as a running sum. The sum
  // over phases 0 to k of S - N I_j stays within 8 x 2040.
  localparam int unsigned ShareSumW = IsenseSumW + 5;
  localparam int unsigned ShareProductW = ShareSumW + RecipW + 1;
  localparam int unsigned ShareShift = 14;
  localparam int unsigned ShareMax = (1 << (TrimW - 1)) - 1;

  localparam logic signed [TrimAccW-1:0] AccMax = ((1 <<< TrimLimitW) - 1) <<< TrimFracW;

  typedef logic [StepW-1:0] step_t;
  typedef logic [PhaseIndexW-1:0] phase_index_t;
  typedef logic [IsenseW:0] pair_sum_t;
  typedef logic [IsenseW+1:0] quad_sum_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [TotalWeightW-1:0] total_weight_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic signed [ShareErrW-1:0] share_err_t;
  typedef logic signed [TrimAccW-1:0] trim_acc_t;
  typedef logic signed [AccSumW-1:0] acc_sum_t;
  typedef logic signed [MeanTopW-1:0] mean_top_t;
  typedef logic signed [MeanW-1:0] mean_t;
  typedef logic signed [DeltaW-1:0] delta_t;
  typedef logic signed [SumW-1:0] trim_sum_t;
  typedef logic signed [TrimW:0] half_trim_t;
  typedef logic signed [ShareSumW-1:0] share_sum_t;
  typedef logic signed [ShareProductW-1:0] share_product_t;

  // Latest code per phase
  isense_array_t latest_q, latest_d;

  // Snapshot and total
  isense_array_t snap_q, snap_d;
  pair_sum_t [NumPairs-1:0] pair_q, pair_d;
  quad_sum_t [NumQuads-1:0] quad_q, quad_d;
  isense_sum_t total_q, total_d;

  // Pass control, captured at the cycle start
  step_t step_q, step_d;
  logic pass_q, pass_d;
  phase_count_t pass_count_q, pass_count_d;
  shift_t pass_gain_q, pass_gain_d;
  logic [TrimLimitW-1:0] pass_limit_q, pass_limit_d;
  logic pass_boost_q, pass_boost_d;
  weight_t pass_weight_q;
  weight_t weight_q, weight_d;
  phase_count_t count_prev_q;

  // Per-pass terms
  acc_sum_t acc_sum_q, acc_sum_d;
  mean_t mean_q, mean_d;
  product_t leave_term_q, leave_term_d;
  share_err_t empty_term_q, empty_term_d;

  // Serial datapath, one phase per clock
  share_err_t share_err_q, share_err_d;
  logic share_leaving_q, share_leaving_d;
  delta_t delta_q, delta_d;

  trim_acc_t [NumPhases-1:0] acc_q, acc_d;

  // Share term
  logic fast_seen_q, fast_seen_d;
  logic pass_share_q, pass_share_d;
  share_sum_t share_sum_q, share_sum_d;
  share_product_t share_product_q, share_product_d;
  share_product_t share_rounded;
  share_product_t share_rounded_q, share_rounded_d;
  trim_t share_value;
  trim_array_t share_q, share_d;
  half_trim_t [NumPhases-1:0] trim_sum;
  trim_array_t trim_q, trim_d;
  half_trim_t [NumPhases-1:0] half_trim;

  logic running;
  logic clear_all;
  logic pass_start;
  logic count_changed;
  logic trim_hold;
  phase_mask_t active_mask;
  total_weight_t total_weight;
  trim_acc_t limit_high;
  trim_acc_t limit_low;
  shift_t base_shift;
  shift_t boost_shift;

  phase_index_t mean_index;
  phase_index_t error_index;
  phase_index_t write_index;
  phase_index_t read_index;
  trim_acc_t acc_read;
  logic mean_step;
  logic error_step;
  logic shift_step;
  logic write_step;
  logic write_active;
  trim_sum_t write_sum;
  trim_acc_t write_value;

  assign running = seq_state_i == SEQ_ON;
  assign clear_all = !cfg_i.enable || !(seq_state_i inside {SEQ_ON, SEQ_SOFT_STOP});
  assign pass_start = cycle_start_i && running && cfg_i.enable && !freeze_i;
  assign count_changed = active_count_i != count_prev_q;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      active_mask[k] = phase_count_t'(k) < active_count_i;
    end
  end

  // Latest codes, cleared while a phase is not driven
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      latest_d[k] = latest_q[k];
      if (isense_valid_i[k]) latest_d[k] = isense_data_i[k];
      if (!driven_i[k]) latest_d[k] = '0;
    end
  end

  // Leave weight
  always_comb begin
    weight_d = weight_q;
    if (pass_start) begin
      if (dropping_i) begin
        if (weight_q != '0) weight_d = weight_q - 1'b1;
      end else if (weight_q != weight_t'(FullWeight)) begin
        weight_d = weight_q + 1'b1;
      end
    end
    if (count_changed || !running) weight_d = weight_t'(FullWeight);
  end

  // Fast mode seen since the last cycle start
  assign fast_seen_d = freeze_i || (fast_seen_q && !cycle_start_i);

  // Pass schedule
  always_comb begin
    step_d = '0;
    if (cycle_start_i) step_d = step_t'(1);
    else if (step_q != '0 && step_q != step_t'(StepWriteLast)) step_d = step_q + 1'b1;
  end

  assign mean_step = step_q >= step_t'(StepMeanFirst) && step_q < step_t'(StepMeanMultiply);
  assign error_step = step_q >= step_t'(StepErrorFirst) &&
      step_q < step_t'(StepErrorFirst + NumPhases);
  assign shift_step = step_q >= step_t'(StepShiftFirst) &&
      step_q < step_t'(StepShiftFirst + NumPhases);
  assign write_step = step_q >= step_t'(StepWriteFirst) && step_q <= step_t'(StepWriteLast);
  assign mean_index = phase_index_t'(step_q - step_t'(StepMeanFirst));
  assign error_index = phase_index_t'(step_q - step_t'(StepErrorFirst));
  assign write_index = phase_index_t'(step_q - step_t'(StepWriteFirst));

  // The mean sum and the write take turns on one read port
  assign read_index = mean_step ? mean_index : write_index;
  assign acc_read = acc_q[read_index];

  // Snapshot and pass settings
  always_comb begin
    snap_d = snap_q;
    pass_d = pass_q;
    pass_count_d = pass_count_q;
    pass_gain_d = pass_gain_q;
    pass_limit_d = pass_limit_q;
    pass_boost_d = pass_boost_q;
    pass_share_d = pass_share_q;
    if (cycle_start_i) begin
      for (int k = 0; k < NumPhases; k++) begin
        snap_d[k] = active_mask[k] ? latest_d[k] : '0;
      end
      pass_d = pass_start;
      pass_count_d = active_count_i;
      pass_gain_d = cfg_i.gain_shift;
      pass_limit_d = cfg_i.trim_limit[TrimW-1] ? '0 : cfg_i.trim_limit[TrimLimitW-1:0];
      pass_boost_d = dropping_i;
      pass_share_d = !dropping_i && !fast_seen_q;
    end else if (step_q == step_t'(StepWriteLast)) begin
      pass_d = 1'b0;
    end
    // A clear or a count change cancels the pass, so the accumulators never change under it
    if (clear_all || count_changed) pass_d = 1'b0;
  end

  // Total, three-stage adder tree
  always_comb begin
    pair_d  = pair_q;
    quad_d  = quad_q;
    total_d = total_q;
    if (step_q == step_t'(StepPair)) begin
      for (int i = 0; i < NumPairs; i++) begin
        pair_d[i] = pair_sum_t'(snap_q[2*i]) + pair_sum_t'(snap_q[2*i+1]);
      end
    end
    if (step_q == step_t'(StepQuad)) begin
      for (int j = 0; j < NumQuads; j++) begin
        quad_d[j] = quad_sum_t'(pair_q[2*j]) + quad_sum_t'(pair_q[2*j+1]);
      end
    end
    if (step_q == step_t'(StepTotal)) total_d = isense_sum_t'(quad_q[0]) + isense_sum_t'(quad_q[1]);
  end

  // Weights and the terms of the leaving phase
  assign total_weight = (pass_count_q == '0) ? '0 :
      ((total_weight_t'(pass_count_q) - total_weight_t'(1)) << FullWeightShift) +
      total_weight_t'(pass_weight_q);

  always_comb begin
    leave_term_d = leave_term_q;
    empty_term_d = empty_term_q;
    if (step_q == step_t'(StepLeaveTerm)) leave_term_d = product_t'(pass_weight_q) * product_t'(total_q);
    if (step_q == step_t'(StepEmptyTerm)) begin
      empty_term_d = share_err_t'({1'b0, leave_term_q}) +
          share_err_t'({1'b0, product_t'(total_weight) * product_t'(UnseenNegativeCode)});
    end
  end

  // Mean of the accumulators, summed serially from the cycle start
  always_comb begin
    acc_sum_d = acc_sum_q;
    mean_d = mean_q;
    if (mean_step) begin
      acc_sum_d = ((mean_index == '0) ? '0 : acc_sum_q) +
          ((phase_count_t'(mean_index) < pass_count_q) ? acc_sum_t'(acc_read) : '0);
    end
    if (step_q == step_t'(StepMeanMultiply)) begin
      mean_d = mean_t'(mean_top_t'(acc_sum_q >>> MeanDropW)) *
          mean_t'({1'b0, phase_reciprocal(pass_count_q)});
    end
  end

  // Share error w_k * S - W * I_k, positive for a phase below its share.
  // The sense cannot show a negative current, so a leaving phase that reads 0 may be sinking
  // current after the boosted steering overshot. We count it as -1 A to steer it back up.
  always_comb begin
    isense_t sample;
    logic leaving;
    product_t weighted;
    sample = snap_q[error_index];
    leaving = phase_count_t'(error_index) + phase_count_t'(1) == pass_count_q;
    weighted = product_t'(total_weight) * product_t'(sample);
    share_err_d = share_err_q;
    share_leaving_d = share_leaving_q;
    if (error_step) begin
      share_leaving_d = leaving;
      if (leaving && pass_boost_q && sample == '0) begin
        share_err_d = empty_term_q;
      end else if (leaving) begin
        share_err_d = share_err_t'({1'b0, leave_term_q}) - share_err_t'({1'b0, weighted});
      end else begin
        share_err_d = share_err_t'({1'b0, product_t'(total_q) << FullWeightShift}) -
            share_err_t'({1'b0, weighted});
      end
    end
  end

  // Share term. We round the running sum of S - N * I_j times round(2^15 / N)
  // at 2^14 and write each phase the step of the rounded sum, so the terms of
  // a pass add up to exactly zero, because the full sum S - N * S/N is zero.
  always_comb begin
    share_sum_t sum_before;
    sum_before = (error_index == '0) ? '0 : share_sum_q;
    share_sum_d = share_sum_q;
    share_product_d = share_product_q;
    if (error_step) begin
      share_sum_d = sum_before + share_sum_t'({1'b0, total_q}) -
          share_sum_t'({1'b0, pass_count_q}) * share_sum_t'({1'b0, snap_q[error_index]});
    end
    if (shift_step) begin
      share_product_d = share_product_t'(share_sum_q) *
          share_product_t'({1'b0, phase_reciprocal(pass_count_q)});
    end
  end

  always_comb begin
    share_product_t share_step;
    share_rounded = (share_product_q >>> ShareShift) +
        share_product_t'(share_product_q[ShareShift-1]);
    share_step = share_rounded - ((write_index == '0) ? '0 : share_rounded_q);
    share_rounded_d = write_step ? share_rounded : share_rounded_q;
    if (share_step > share_product_t'(ShareMax)) share_value = trim_t'(ShareMax);
    else if (share_step < -share_product_t'(ShareMax)) share_value = -trim_t'(ShareMax);
    else share_value = trim_t'(share_step);
  end

  // Increment minus the mean
  always_comb begin
    base_shift = shift_t'(BaseShift) - pass_gain_q;
    boost_shift = (pass_gain_q < shift_t'(BoostShift)) ? shift_t'(BaseShift) :
        base_shift + shift_t'(BoostShift);
    delta_d = delta_q;
    if (shift_step) begin
      if (pass_boost_q && share_leaving_q) begin
        delta_d = (delta_t'(share_err_q) <<< boost_shift) - (delta_t'(mean_q) <<< MeanShift);
      end else begin
        delta_d = (delta_t'(share_err_q) <<< base_shift) - (delta_t'(mean_q) <<< MeanShift);
      end
    end
  end

  // Accumulator write, one phase per clock
  assign limit_high = trim_acc_t'({1'b0, pass_limit_q}) <<< TrimFracW;
  assign limit_low = -limit_high;
  assign write_active = write_step && pass_q && phase_count_t'(write_index) < pass_count_q;
  assign write_sum = trim_sum_t'(acc_read) + trim_sum_t'(delta_q);

  always_comb begin
    if (write_sum > trim_sum_t'(limit_high)) write_value = limit_high;
    else if (write_sum < trim_sum_t'(limit_low)) write_value = limit_low;
    else write_value = trim_acc_t'(write_sum);
  end

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      acc_d[k] = acc_q[k];
      if (write_active && write_index == phase_index_t'(k)) acc_d[k] = write_value;
      if (clear_all || count_changed || !active_mask[k]) acc_d[k] = '0;
    end
  end

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      share_d[k] = share_q[k];
      if (write_active && write_index == phase_index_t'(k)) begin
        share_d[k] = pass_share_q ? share_value : '0;
      end
      if (clear_all || count_changed || !active_mask[k]) share_d[k] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      snap_q <= '0;
      pair_q <= '0;
      quad_q <= '0;
      total_q <= '0;
      step_q <= '0;
      pass_q <= 1'b0;
      pass_count_q <= '0;
      pass_gain_q <= '0;
      pass_limit_q <= '0;
      pass_boost_q <= 1'b0;
      pass_weight_q <= weight_t'(FullWeight);
      weight_q <= weight_t'(FullWeight);
      count_prev_q <= phase_count_t'(NumPhases);
      acc_sum_q <= '0;
      mean_q <= '0;
      leave_term_q <= '0;
      empty_term_q <= '0;
      share_err_q <= '0;
      share_leaving_q <= 1'b0;
      delta_q <= '0;
      acc_q <= '0;
      fast_seen_q <= 1'b0;
      pass_share_q <= 1'b0;
      share_sum_q <= '0;
      share_product_q <= '0;
      share_rounded_q <= '0;
      share_q <= '0;
    end else begin
      latest_q <= latest_d;
      snap_q <= snap_d;
      pair_q <= pair_d;
      quad_q <= quad_d;
      total_q <= total_d;
      step_q <= step_d;
      pass_q <= pass_d;
      pass_count_q <= pass_count_d;
      pass_gain_q <= pass_gain_d;
      pass_limit_q <= pass_limit_d;
      pass_boost_q <= pass_boost_d;
      if (cycle_start_i) pass_weight_q <= weight_d;
      weight_q <= weight_d;
      count_prev_q <= active_count_i;
      acc_sum_q <= acc_sum_d;
      mean_q <= mean_d;
      leave_term_q <= leave_term_d;
      empty_term_q <= empty_term_d;
      share_err_q <= share_err_d;
      share_leaving_q <= share_leaving_d;
      delta_q <= delta_d;
      acc_q <= acc_d;
      fast_seen_q <= fast_seen_d;
      pass_share_q <= pass_share_d;
      share_sum_q <= share_sum_d;
      share_product_q <= share_product_d;
      share_rounded_q <= share_rounded_d;
      share_q <= share_d;
    end
  end

  // Trims rounded to nearest, so a small negative accumulator does not give -1.
  // The register holds while the pass is part written, so every trim moves in one clock.
  assign trim_hold = pass_q && step_q > step_t'(StepWriteFirst) && step_q <= step_t'(StepWriteLast);

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      half_trim[k] = half_trim_t'(acc_q[k][TrimAccW-1:TrimFracW-1]) + half_trim_t'(1);
      trim_sum[k]  = (half_trim[k] >>> 1) + half_trim_t'(share_q[k]);
      if (trim_hold) trim_d[k] = trim_q[k];
      else if (trim_sum[k] > half_trim_t'(ShareMax)) trim_d[k] = trim_t'(ShareMax);
      else if (trim_sum[k] < -half_trim_t'(ShareMax)) trim_d[k] = -trim_t'(ShareMax);
      else trim_d[k] = trim_t'(trim_sum[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trim_q <= '0;
    else trim_q <= trim_d;
  end

  assign trims_o = trim_q;
  assign isense_latest_o = latest_q;
  assign total_o = total_q;
  assign total_valid_o = step_q == step_t'(StepTotalValid);
  assign status_o = '{trims: trims_o, total: total_q};

  logic acc_in_range;
  always_comb begin
    acc_in_range = 1'b1;
    for (int k = 0; k < NumPhases; k++) begin
      if (acc_q[k] > AccMax || acc_q[k] < -AccMax) acc_in_range = 1'b0;
    end
  end

  for (genvar k = 0; k < NumPhases; k++) begin : g_inactive
    `BVR_ASSERT(a_inactive_cleared, !active_mask[k] |=> acc_q[k] == '0)
  end

  // Saturation at the trim limit of the pass, never a wrap
  `BVR_ASSERT(a_write_saturates, write_active |-> write_value <= limit_high &&
                                 write_value >= limit_low)
  `BVR_ASSERT(a_acc_in_range, acc_in_range)

  // Cycle starts are 512 clocks apart, so a pass ends before the next one starts
  `BVR_ASSERT(a_pass_alone, cycle_start_i |-> step_q == '0)
  `BVR_ASSERT(a_pass_ends, cycle_start_i |-> ##(StepWriteLast + 1) step_q == '0 && !pass_q)
  `BVR_ASSERT(a_step_in_range, step_q <= step_t'(StepWriteLast))
  `BVR_ASSERT(a_count_change_clears, count_changed |=> acc_q == '0 && !pass_q)
  `BVR_ASSERT(a_clear_cancels, clear_all |=> !pass_q)
  `BVR_ASSERT(a_count_in_range, active_count_i <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_total_in_range, total_valid_o |-> total_o <= isense_sum_t'(NumPhases * 255))
  `BVR_ASSERT(a_weight_in_range, weight_q <= weight_t'(FullWeight))
  `BVR_ASSERT_KNOWN(a_trims_known, trims_o)
  `BVR_ASSERT_KNOWN(a_total_known, {total_valid_o, total_o})
  `BVR_ASSERT_KNOWN(a_inputs_known, {cycle_start_i, freeze_i, dropping_i, active_count_i})

endmodule
