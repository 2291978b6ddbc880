// Saturation properties of the compensator accumulators, bound into bvr_compensator
module bvr_compensator_props
  import bvr_pkg::*;
#(
    parameter int unsigned WideW = AccW + 2,
    parameter int unsigned DerivativeSumW = 24
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             x_valid_i,
    // Accumulator state and the pipeline sums that feed it
    input acc_t                             integral_q,
    input acc_t                             offset_q,
    input logic                             s3_valid_q,
    input logic signed [WideW-1:0]          s3_integral_base_q,
    input acc_t                             s3_integral_step_q,
    input logic signed [DerivativeSumW-1:0] s3_filter_term_q,
    input logic signed [DerivativeSumW-1:0] s3_difference_term_q,
    input logic                             s4_valid_q,
    input logic signed [WideW-1:0]          integral_sum_selected,
    input logic signed [DerivativeSumW-1:0] s4_derivative_sum_q,
    input acc_t                             integral_new,
    input logic signed [DerivW-1:0]         derivative,
    input logic                             s5_valid_q,
    input acc_t                             s5_proportional_q,
    input acc_t                             s5_integral_new_q,
    input acc_t                             s5_integral_kept_q,
    input logic                             s6_valid_q,
    input acc_t                             s6_pi_new_q,
    input acc_t                             s6_pi_old_q,
    input logic signed [DerivW-1:0]         s6_derivative_q,
    input acc_t                             s6_proportional_q,
    input acc_t                             s6_integral_preload_q
);

  `include "bvr_assert.svh"

  localparam int unsigned ExactW = WideW + 2;
  localparam int unsigned DerivativeShift = AccFracW - DerivFracW;

  typedef logic signed [ExactW-1:0] exact_t;

  localparam exact_t IntegralMax = exact_t'((64'sd1 <<< (AccW - 2)) - 1);
  localparam exact_t IntegralMin = exact_t'(-(64'sd1 <<< (AccW - 2)));
  localparam exact_t AccMax = exact_t'((64'sd1 <<< (AccW - 1)) - 1);
  localparam exact_t AccMin = exact_t'(-(64'sd1 <<< (AccW - 1)));
  localparam exact_t DerivativeSumMax = exact_t'((64'sd1 <<< (DerivativeSumW - 1)) - 1);
  localparam exact_t DerivativeSumMin = exact_t'(-(64'sd1 <<< (DerivativeSumW - 1)));
  localparam exact_t DerivativeMax = exact_t'((64'sd1 <<< (DerivW - 1)) - 1);
  localparam exact_t DerivativeMin = exact_t'(-(64'sd1 <<< (DerivW - 1)));

  function automatic exact_t clamp(exact_t value, exact_t low, exact_t high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic logic fits_acc(exact_t value);
    return value >= AccMin && value <= AccMax;
  endfunction

  // Exact sums, two bits wider than the widest operand
  exact_t integral_sum_exact;
  exact_t integral_sum_unbled_exact;
  exact_t derivative_sum_exact;
  exact_t derivative_aligned;
  exact_t pi_new_exact;
  exact_t pi_old_exact;
  exact_t sum_new_exact;
  exact_t sum_old_exact;
  exact_t sum_preload_exact;

  assign integral_sum_exact = exact_t'(s3_integral_base_q) + exact_t'(s3_integral_step_q);
  assign integral_sum_unbled_exact = exact_t'(integral_q) + exact_t'(s3_integral_step_q);
  assign derivative_sum_exact = exact_t'(s3_filter_term_q) + exact_t'(s3_difference_term_q);
  assign derivative_aligned = exact_t'(s6_derivative_q) <<< DerivativeShift;
  assign pi_new_exact = exact_t'(s5_proportional_q) + exact_t'(s5_integral_new_q);
  assign pi_old_exact = exact_t'(s5_proportional_q) + exact_t'(s5_integral_kept_q);
  assign sum_new_exact = exact_t'(s6_pi_new_q) + derivative_aligned;
  assign sum_old_exact = exact_t'(s6_pi_old_q) + derivative_aligned;
  assign sum_preload_exact = exact_t'(s6_proportional_q) + exact_t'(s6_integral_preload_q);

  logic integral_in_range;
  logic integral_sum_fits;
  logic integral_clamped;
  logic derivative_sum_fits;
  logic derivative_clamped;
  logic pi_fits;
  logic sum_fits;

  assign integral_in_range = exact_t'(integral_q) >= IntegralMin && exact_t'(integral_q) <= IntegralMax &&
      exact_t'(offset_q) >= IntegralMin && exact_t'(offset_q) <= IntegralMax;
  assign integral_sum_fits = !s3_valid_q ||
      (fits_acc(integral_sum_exact) && fits_acc(integral_sum_unbled_exact));
  assign integral_clamped = !s4_valid_q ||
      exact_t'(integral_new) == clamp(exact_t'(integral_sum_selected), IntegralMin, IntegralMax);
  assign derivative_sum_fits = !s3_valid_q ||
      (derivative_sum_exact >= DerivativeSumMin && derivative_sum_exact <= DerivativeSumMax);
  assign derivative_clamped = !s4_valid_q ||
      exact_t'(derivative) == clamp(exact_t'(s4_derivative_sum_q), DerivativeMin, DerivativeMax);
  assign pi_fits = !s5_valid_q || (fits_acc(pi_new_exact) && fits_acc(pi_old_exact));
  assign sum_fits = !s6_valid_q ||
      (fits_acc(sum_new_exact) && fits_acc(sum_old_exact) && fits_acc(sum_preload_exact));

`ifdef FORMAL
  // Samples come every 16 clocks or more
  localparam int unsigned SampleGap = SampleSpacing - 1;
  logic init_q = 1'b1;
  logic [4:0] since_sample_q = '0;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (x_valid_i) since_sample_q <= '0;
    else if (since_sample_q != '1) since_sample_q <= since_sample_q + 5'd1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (x_valid_i) assume (since_sample_q >= 5'(SampleGap));
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_integral_in_range : assert (integral_in_range);
      p_integral_sum_fits : assert (integral_sum_fits);
      p_integral_clamped : assert (integral_clamped);
      p_derivative_sum_fits : assert (derivative_sum_fits);
      p_derivative_clamped : assert (derivative_clamped);
      p_pi_fits : assert (pi_fits);
      p_sum_fits : assert (sum_fits);
    end
  end
`else
  `BVR_ASSERT(p_integral_in_range, integral_in_range)
  `BVR_ASSERT(p_integral_sum_fits, s3_valid_q |-> fits_acc(integral_sum_exact) &&
              fits_acc(integral_sum_unbled_exact))
  `BVR_ASSERT(p_integral_clamped, integral_clamped)
  `BVR_ASSERT(p_derivative_sum_fits, s3_valid_q |->
              derivative_sum_exact >= DerivativeSumMin && derivative_sum_exact <= DerivativeSumMax)
  `BVR_ASSERT(p_derivative_clamped, derivative_clamped)
  `BVR_ASSERT(p_pi_fits, s5_valid_q |-> fits_acc(pi_new_exact) && fits_acc(pi_old_exact))
  `BVR_ASSERT(p_sum_fits, s6_valid_q |-> fits_acc(sum_new_exact) && fits_acc(sum_old_exact) &&
              fits_acc(sum_preload_exact))
`endif

endmodule

bind bvr_compensator bvr_compensator_props u_formal_props (.*);
