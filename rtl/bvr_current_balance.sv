// Current balance. At every cycle start we snapshot the latest current code
// of each active phase and sum them, and in ON a pass then moves every trim
// accumulator by its share error w_k*S - W*I_k minus the mean of the
// accumulators. The share errors sum to zero exactly, so only saturation and
// the drop boost can shift the common mode, and the mean removal takes that
// back out on the next pass. The pass walks down an eight-clock pipeline with
// one multiply or one wide add per stage.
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
  localparam int unsigned Stages = 6;

  // Accumulator format, duty LSB with 22 fraction bits
  localparam int unsigned TrimAccW = 32;
  localparam int unsigned TrimFracW = TrimAccW - TrimW;
  localparam int unsigned TrimLimitW = TrimW - 1;

  // Share weights, 8 for a full share
  localparam int unsigned WeightW = 4;
  localparam int unsigned FullWeight = 8;
  localparam int unsigned TotalWeightW = 7;
  localparam int unsigned ProductW = TotalWeightW + IsenseW;
  localparam int unsigned ShareErrW = ProductW + 1;
  localparam int unsigned UnseenNegativeCode = 8;

  // Mean removal, top 16 bits of the sum times round(2^15 / N)
  localparam int unsigned AccPairW = TrimAccW + 1;
  localparam int unsigned AccQuadW = TrimAccW + 2;
  localparam int unsigned AccSumW = TrimAccW + 3;
  localparam int unsigned MeanDropW = 19;
  localparam int unsigned MeanTopW = AccSumW - MeanDropW;
  localparam int unsigned RecipW = 16;
  localparam int unsigned MeanW = MeanTopW + RecipW + 1;
  localparam int unsigned MeanShift = 4;

  // Increment shift, boosted by four places for the leaving phase
  localparam int unsigned BaseShift = 15;
  localparam int unsigned BoostShift = 4;
  localparam int unsigned DeltaW = TrimAccW + 4;
  localparam int unsigned SumW = DeltaW + 1;

  localparam logic signed [TrimAccW-1:0] AccMax = ((1 <<< TrimLimitW) - 1) <<< TrimFracW;

  typedef logic [IsenseW:0] pair_sum_t;
  typedef logic [IsenseW+1:0] quad_sum_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [TotalWeightW-1:0] total_weight_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic signed [ShareErrW-1:0] share_err_t;
  typedef logic signed [TrimAccW-1:0] trim_acc_t;
  typedef logic signed [AccPairW-1:0] acc_pair_t;
  typedef logic signed [AccQuadW-1:0] acc_quad_t;
  typedef logic signed [AccSumW-1:0] acc_sum_t;
  typedef logic signed [MeanTopW-1:0] mean_top_t;
  typedef logic [RecipW-1:0] recip_t;
  typedef logic signed [MeanW-1:0] mean_t;
  typedef logic signed [DeltaW-1:0] delta_t;
  typedef logic signed [SumW-1:0] trim_sum_t;
  typedef logic signed [TrimW:0] half_trim_t;

  // round(2^15 / N), only a constant table
  function automatic recip_t reciprocal(phase_count_t count);
    case (count)
      4'd1: return recip_t'(32768);
      4'd2: return recip_t'(16384);
      4'd3: return recip_t'(10923);
      4'd4: return recip_t'(8192);
      4'd5: return recip_t'(6554);
      4'd6: return recip_t'(5461);
      4'd7: return recip_t'(4681);
      4'd8: return recip_t'(4096);
      default: return '0;
    endcase
  endfunction

  // Latest code per phase
  isense_array_t latest_q, latest_d;

  // Sample path
  isense_array_t snap_q, snap_d;
  pair_sum_t [NumPairs-1:0] pair_q, pair_d;
  quad_sum_t [NumQuads-1:0] quad_q, quad_d;
  isense_sum_t total_q, total_d;
  product_t [NumPhases-1:0] product_q, product_d;
  share_err_t [NumPhases-1:0] share_err_q, share_err_d;
  delta_t [NumPhases-1:0] delta_q, delta_d;

  // Mean path
  acc_pair_t [NumPairs-1:0] acc_pair_q, acc_pair_d;
  acc_quad_t [NumQuads-1:0] acc_quad_q, acc_quad_d;
  acc_sum_t acc_sum_q, acc_sum_d;
  mean_t mean_q, mean_d;

  // Pass control, captured at the cycle start
  logic [Stages-1:0] stage_q;
  logic pass_q, pass_d;
  phase_count_t pass_count_q, pass_count_d;
  shift_t pass_gain_q, pass_gain_d;
  logic [TrimLimitW-1:0] pass_limit_q, pass_limit_d;
  logic pass_boost_q, pass_boost_d;
  weight_t pass_weight_q;
  weight_t weight_q, weight_d;
  phase_count_t count_prev_q;

  trim_acc_t [NumPhases-1:0] acc_q, acc_d;
  trim_array_t trim_q, trim_d;
  half_trim_t [NumPhases-1:0] half_trim;

  logic running;
  logic clear_all;
  logic pass_start;
  logic count_changed;
  phase_mask_t active_mask;
  phase_mask_t pass_mask;
  total_weight_t total_weight;
  trim_acc_t limit_high;
  shift_t base_shift;
  shift_t boost_shift;
  trim_acc_t limit_low;

  assign running = seq_state_i == SEQ_ON;
  assign clear_all = !cfg_i.enable || !(seq_state_i inside {SEQ_ON, SEQ_SOFT_STOP});
  assign pass_start = cycle_start_i && running && cfg_i.enable && !freeze_i;
  assign count_changed = active_count_i != count_prev_q;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      active_mask[k] = phase_count_t'(k) < active_count_i;
      pass_mask[k]   = phase_count_t'(k) < pass_count_q;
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

  // Snapshot and pass settings
  always_comb begin
    snap_d = snap_q;
    pass_d = pass_q;
    pass_count_d = pass_count_q;
    pass_gain_d = pass_gain_q;
    pass_limit_d = pass_limit_q;
    pass_boost_d = pass_boost_q;
    if (cycle_start_i) begin
      for (int k = 0; k < NumPhases; k++) begin
        snap_d[k] = active_mask[k] ? latest_d[k] : '0;
      end
      pass_d = pass_start;
      pass_count_d = active_count_i;
      pass_gain_d = cfg_i.gain_shift;
      pass_limit_d = cfg_i.trim_limit[TrimW-1] ? '0 : cfg_i.trim_limit[TrimLimitW-1:0];
      pass_boost_d = dropping_i;
    end
    // A count change moves every sampling point, so a pass that saw the old count is dropped
    if (count_changed) pass_d = 1'b0;
  end

  // Total, three-stage adder tree
  always_comb begin
    pair_d  = pair_q;
    quad_d  = quad_q;
    total_d = total_q;
    if (stage_q[0]) begin
      for (int i = 0; i < NumPairs; i++) begin
        pair_d[i] = pair_sum_t'(snap_q[2*i]) + pair_sum_t'(snap_q[2*i+1]);
      end
    end
    if (stage_q[1]) begin
      for (int j = 0; j < NumQuads; j++) begin
        quad_d[j] = quad_sum_t'(pair_q[2*j]) + quad_sum_t'(pair_q[2*j+1]);
      end
    end
    if (stage_q[2]) total_d = isense_sum_t'(quad_q[0]) + isense_sum_t'(quad_q[1]);
  end

  // Weighted samples W * I_k
  assign total_weight = (pass_count_q == '0) ? '0 :
      ((total_weight_t'(pass_count_q) - total_weight_t'(1)) << 3) + total_weight_t'(pass_weight_q);

  always_comb begin
    product_d = product_q;
    if (stage_q[0]) begin
      for (int k = 0; k < NumPhases; k++) begin
        product_d[k] = product_t'(total_weight) * product_t'(snap_q[k]);
      end
    end
  end

  // Share errors w_k * S - W * I_k, positive for a phase below its share.
  // The sense cannot show a negative current, so a leaving phase that reads 0 may be sinking
  // current after the boosted steering overshot. We count it as -1 A to steer it back up.
  always_comb begin
    share_err_d = share_err_q;
    if (stage_q[3]) begin
      for (int k = 0; k < NumPhases; k++) begin
        if (phase_count_t'(k + 1) == pass_count_q && pass_boost_q && snap_q[k] == '0) begin
          share_err_d[k] = share_err_t'({1'b0, product_t'(pass_weight_q) * product_t'(total_q)}) +
              share_err_t'({1'b0, product_t'(total_weight) * product_t'(UnseenNegativeCode)});
        end else if (phase_count_t'(k + 1) == pass_count_q) begin
          share_err_d[k] = share_err_t'({1'b0, product_t'(pass_weight_q) * product_t'(total_q)}) -
              share_err_t'({1'b0, product_q[k]});
        end else begin
          share_err_d[k] = share_err_t'({1'b0, product_t'(total_q) << 3}) -
              share_err_t'({1'b0, product_q[k]});
        end
      end
    end
  end

  // Mean of the accumulators as they stand at the cycle start
  always_comb begin
    acc_pair_d = acc_pair_q;
    acc_quad_d = acc_quad_q;
    acc_sum_d = acc_sum_q;
    mean_d = mean_q;
    if (cycle_start_i) begin
      for (int i = 0; i < NumPairs; i++) begin
        acc_pair_d[i] = (active_mask[2*i] ? acc_pair_t'(acc_q[2*i]) : '0) +
            (active_mask[2*i+1] ? acc_pair_t'(acc_q[2*i+1]) : '0);
      end
    end
    if (stage_q[0]) begin
      for (int j = 0; j < NumQuads; j++) begin
        acc_quad_d[j] = acc_quad_t'(acc_pair_q[2*j]) + acc_quad_t'(acc_pair_q[2*j+1]);
      end
    end
    if (stage_q[1]) acc_sum_d = acc_sum_t'(acc_quad_q[0]) + acc_sum_t'(acc_quad_q[1]);
    if (stage_q[2]) begin
      mean_d = mean_t'(mean_top_t'(acc_sum_q >>> MeanDropW)) *
          mean_t'({1'b0, reciprocal(pass_count_q)});
    end
  end

  // Increments minus the mean
  always_comb begin
    base_shift = shift_t'(BaseShift) - pass_gain_q;
    boost_shift = (pass_gain_q < shift_t'(BoostShift)) ? shift_t'(BaseShift) :
        base_shift + shift_t'(BoostShift);
    delta_d = delta_q;
    if (stage_q[4]) begin
      for (int k = 0; k < NumPhases; k++) begin
        if (pass_boost_q && (phase_count_t'(k + 1) == pass_count_q)) begin
          delta_d[k] = (delta_t'(share_err_q[k]) <<< boost_shift) - (delta_t'(mean_q) <<< MeanShift);
        end else begin
          delta_d[k] = (delta_t'(share_err_q[k]) <<< base_shift) - (delta_t'(mean_q) <<< MeanShift);
        end
      end
    end
  end

  // Accumulators
  assign limit_high = trim_acc_t'({1'b0, pass_limit_q}) <<< TrimFracW;
  assign limit_low  = -limit_high;

  always_comb begin
    trim_sum_t sum;
    for (int k = 0; k < NumPhases; k++) begin
      acc_d[k] = acc_q[k];
      sum = trim_sum_t'(acc_q[k]) + trim_sum_t'(delta_q[k]);
      if (stage_q[5] && pass_q && pass_mask[k]) begin
        if (sum > trim_sum_t'(limit_high)) acc_d[k] = limit_high;
        else if (sum < trim_sum_t'(limit_low)) acc_d[k] = limit_low;
        else acc_d[k] = trim_acc_t'(sum);
      end
      if (clear_all || count_changed || !active_mask[k]) acc_d[k] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      snap_q <= '0;
      pair_q <= '0;
      quad_q <= '0;
      total_q <= '0;
      product_q <= '0;
      share_err_q <= '0;
      delta_q <= '0;
      acc_pair_q <= '0;
      acc_quad_q <= '0;
      acc_sum_q <= '0;
      mean_q <= '0;
      stage_q <= '0;
      pass_q <= 1'b0;
      pass_count_q <= '0;
      pass_gain_q <= '0;
      pass_limit_q <= '0;
      pass_boost_q <= 1'b0;
      pass_weight_q <= weight_t'(FullWeight);
      weight_q <= weight_t'(FullWeight);
      count_prev_q <= '0;
      acc_q <= '0;
    end else begin
      latest_q <= latest_d;
      snap_q <= snap_d;
      pair_q <= pair_d;
      quad_q <= quad_d;
      total_q <= total_d;
      product_q <= product_d;
      share_err_q <= share_err_d;
      delta_q <= delta_d;
      acc_pair_q <= acc_pair_d;
      acc_quad_q <= acc_quad_d;
      acc_sum_q <= acc_sum_d;
      mean_q <= mean_d;
      stage_q <= {stage_q[Stages-2:0], cycle_start_i};
      pass_q <= pass_d;
      pass_count_q <= pass_count_d;
      pass_gain_q <= pass_gain_d;
      pass_limit_q <= pass_limit_d;
      pass_boost_q <= pass_boost_d;
      if (cycle_start_i) pass_weight_q <= weight_d;
      weight_q <= weight_d;
      count_prev_q <= active_count_i;
      acc_q <= acc_d;
    end
  end

  // Trims rounded to nearest, so a small negative accumulator does not give -1
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      half_trim[k] = half_trim_t'(acc_q[k][TrimAccW-1:TrimFracW-1]) + half_trim_t'(1);
      trim_d[k] = trim_t'(half_trim[k] >>> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trim_q <= '0;
    else trim_q <= trim_d;
  end

  assign trims_o = trim_q;
  assign isense_latest_o = latest_q;
  assign total_o = total_q;
  assign total_valid_o = stage_q[3];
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
    // Saturation at the trim limit of the pass, never a wrap
    `BVR_ASSERT(
        a_pass_saturates,
        stage_q[5] && pass_q && pass_mask[k] |=> acc_q[k] <= limit_high && acc_q[k] >= limit_low)
  end

  // Cycle starts are 512 clocks apart, so two passes never share the pipeline
  `BVR_ASSERT(a_pass_alone, cycle_start_i |-> stage_q == '0)
  `BVR_ASSERT(a_count_change_clears, count_changed |=> acc_q == '0 && !pass_q)
  `BVR_ASSERT(a_count_in_range, active_count_i <= phase_count_t'(NumPhases))
  `BVR_ASSERT(a_total_in_range, total_valid_o |-> total_o <= isense_sum_t'(NumPhases * 255))
  `BVR_ASSERT(a_weight_in_range, weight_q <= weight_t'(FullWeight))
  `BVR_ASSERT(a_acc_in_range, acc_in_range)
  `BVR_ASSERT_KNOWN(a_trims_known, trims_o)
  `BVR_ASSERT_KNOWN(a_total_known, {total_valid_o, total_o})
  `BVR_ASSERT_KNOWN(a_inputs_known, {cycle_start_i, freeze_i, dropping_i, active_count_i})

endmodule
