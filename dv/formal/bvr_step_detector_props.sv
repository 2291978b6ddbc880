// No-wrap properties of the detector's moving sum, slope and reference lag, bound into
// bvr_step_detector
module bvr_step_detector_props
  import bvr_pkg::*;
#(
    parameter int unsigned MaxTaps = 8,
    parameter int unsigned XW = 12,
    parameter int unsigned LagW = VrefW + 8
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                raw_valid_i,
    // Accumulator state and the sums that update it
    input logic                                s1_valid_q,
    input logic signed [LagW:0]                s1_diff_q,
    input logic [LagW-1:0]                     lag_q,
    input logic signed [LagW:0]                lag_step,
    input logic                                s3_valid_q,
    input logic                                s3_restart_q,
    input logic signed [XW-1:0]                s3_x_q,
    input logic signed [MaxTaps-1:0][XW-1:0]   x_history_q,
    input logic [$clog2(MaxTaps)-1:0]          window_q,
    input sum_t                                sum_q,
    input logic                                s4_valid_q,
    input logic                                s4_fill_q,
    input logic signed [DetectSumW:0]          d_raw,
    input detect_t                             d_next,
    input logic                                d_valid_q,
    input logic                                s5_fill_q,
    input logic                                step_hit,
    input detect_t                             d_q,
    input slope_t                              slope_q
);

  `include "bvr_assert.svh"

  localparam int unsigned ExactW = 24;
  localparam int unsigned SlopeShift = 3;
  localparam int unsigned LagFracW = 8;

  typedef logic signed [ExactW-1:0] exact_t;

  localparam exact_t SumMax = exact_t'((1 <<< (DetectSumW - 1)) - 1);
  localparam exact_t SumMin = exact_t'(-(1 <<< (DetectSumW - 1)));
  localparam exact_t SlopeMax = exact_t'((1 <<< (DetectSlopeW - 1)) - 1);
  localparam exact_t SlopeMin = exact_t'(-(1 <<< (DetectSlopeW - 1)));
  localparam exact_t DetectMax = exact_t'((1 <<< (DetectW - 1)) - 1);
  localparam exact_t DetectMin = exact_t'(-(1 <<< (DetectW - 1)));
  localparam exact_t LagTop = exact_t'(1 <<< LagW);
  localparam exact_t RefTop = exact_t'(((1 <<< VrefW) - 1) <<< LagFracW);

  exact_t sum_next_exact;
  exact_t slope_next_exact;
  exact_t lag_next_exact;
  exact_t lag_target;
  logic sum_fits;
  logic slope_fits;
  logic lag_fits;
  logic difference_clamped;

  assign sum_next_exact = s3_restart_q ? exact_t'(s3_x_q) :
      exact_t'(sum_q) + exact_t'(s3_x_q) - exact_t'($signed(x_history_q[window_q]));
  assign slope_next_exact = exact_t'(slope_q) - exact_t'(slope_q >>> SlopeShift) + exact_t'(d_q);
  assign lag_next_exact = exact_t'(lag_q) + exact_t'(lag_step);
  assign lag_target = exact_t'(lag_q) + exact_t'(s1_diff_q);

  assign sum_fits = !s3_valid_q || (sum_next_exact >= SumMin && sum_next_exact <= SumMax);
  assign slope_fits = !(d_valid_q && !s5_fill_q && !step_hit) ||
      (slope_next_exact >= SlopeMin && slope_next_exact <= SlopeMax);
  assign lag_fits = !s1_valid_q || (lag_next_exact >= 0 && lag_next_exact < LagTop);
  assign difference_clamped = !(s4_valid_q && !s4_fill_q) ||
      exact_t'(d_next) == (exact_t'(d_raw) > DetectMax ? DetectMax :
                           exact_t'(d_raw) < DetectMin ? DetectMin : exact_t'(d_raw));

`ifdef FORMAL
  // Raw samples come every 16 clocks, so one sample leaves the sum stage
  // before the next one enters. We assume at least 6 clocks.
  localparam int unsigned RawGap = 5;
  logic init_q = 1'b1;
  logic [2:0] since_raw_q = '0;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (raw_valid_i) since_raw_q <= '0;
    else if (since_raw_q != '1) since_raw_q <= since_raw_q + 3'd1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (raw_valid_i) assume (since_raw_q >= 3'(RawGap));
  end

`ifdef FORMAL_SUM
  // Bounded check only. The window-sum lemma that would make it inductive compares two adder
  // trees of different order, which no installed solver closes in minutes.
  always @(posedge clk_i) begin
    if (!init_q) begin
      p_sum_fits : assert (sum_fits);
    end
  end
`endif

`ifdef FORMAL_RANGE
  // Lemma for induction
  always @(posedge clk_i) begin
    if (!init_q) begin
      l_lag_target : assert (!s1_valid_q || (lag_target >= 0 && lag_target <= RefTop));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_slope_fits : assert (slope_fits);
      p_lag_fits : assert (lag_fits);
      p_difference_clamped : assert (difference_clamped);
    end
  end
`endif
`else
  `BVR_ASSERT(p_sum_fits, s3_valid_q |-> sum_next_exact >= SumMin && sum_next_exact <= SumMax)
  `BVR_ASSERT(p_slope_fits, d_valid_q && !s5_fill_q && !step_hit |->
              slope_next_exact >= SlopeMin && slope_next_exact <= SlopeMax)
  `BVR_ASSERT(p_lag_fits, s1_valid_q |-> lag_next_exact >= 0 && lag_next_exact < LagTop)
  `BVR_ASSERT(p_difference_clamped, difference_clamped)
`endif

endmodule

bind bvr_step_detector bvr_step_detector_props u_formal_props (.*);
