// Saturation properties of the compensator integrator and sums, bound into bvr_comp_pid
module bvr_compensator_props
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
#(
    parameter int unsigned ProductW = CoefW + VrefW + 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       entry_i,
    input logic                 [8:1] stage_valid_i,
    input logic signed [ProductW-1:0] product_q,
    // Integrator state and the sums that feed it
    input acc_t                       integral_q,
    input wide_t                      integral_base_i,
    input acc_t                       integral_step_q,
    input wide_t                      integral_sum_selected,
    input acc_t                       integral_new,
    input acc_t                       proportional_q,
    input acc_t                       integral_new_q,
    input acc_t                       integral_kept_q,
    input acc_t                       pi_new_q,
    input acc_t                       pi_old_q,
    input deriv_t                     derivative_i,
    input acc_t                       integral_preload_i
);

  `include "bvr_assert.svh"

  localparam int unsigned ExactW = WideW + 2;
  localparam int unsigned DerivativeShift = AccFracW - DerivFracW;
  // Widest product of a 17-bit coefficient operand and the 11-bit x
  localparam int unsigned SampleProductW = CoefW + 1 + DecW;

  typedef logic signed [ExactW-1:0] exact_t;

  localparam exact_t ExactIntegralMax = exact_t'(IntegralMax);
  localparam exact_t ExactIntegralMin = exact_t'(IntegralMin);
  localparam exact_t AccMax = exact_t'((64'sd1 <<< (AccW - 1)) - 1);
  localparam exact_t AccMin = exact_t'(-(64'sd1 <<< (AccW - 1)));
  localparam exact_t WideMax = exact_t'((64'sd1 <<< (WideW - 1)) - 1);
  localparam exact_t WideMin = exact_t'(-(64'sd1 <<< (WideW - 1)));

  function automatic exact_t clamp(exact_t value, exact_t low, exact_t high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic logic fits_acc(exact_t value);
    return value >= AccMin && value <= AccMax;
  endfunction

  function automatic logic fits_wide(exact_t value);
    return value >= WideMin && value <= WideMax;
  endfunction

  // Exact sums, two bits wider than the widest operand
  exact_t integral_sum_exact;
  exact_t integral_sum_unbled_exact;
  exact_t derivative_aligned;
  exact_t pi_new_exact;
  exact_t pi_old_exact;
  exact_t sum_new_exact;
  exact_t sum_old_exact;
  exact_t sum_preload_exact;

  assign integral_sum_exact = exact_t'(integral_base_i) + exact_t'(integral_step_q);
  assign integral_sum_unbled_exact = exact_t'(integral_q) + exact_t'(integral_step_q);
  assign derivative_aligned = exact_t'(derivative_i) <<< DerivativeShift;
  assign pi_new_exact = exact_t'(proportional_q) + exact_t'(integral_new_q);
  assign pi_old_exact = exact_t'(proportional_q) + exact_t'(integral_kept_q);
  assign sum_new_exact = exact_t'(pi_new_q) + derivative_aligned;
  assign sum_old_exact = exact_t'(pi_old_q) + derivative_aligned;
  assign sum_preload_exact = exact_t'(proportional_q) + exact_t'(integral_preload_i);

  logic integral_in_range;
  logic integral_sum_fits;
  logic integral_clamped;
  logic pi_fits;
  logic sum_fits;

  assign integral_in_range =
      exact_t'(integral_q) >= ExactIntegralMin && exact_t'(integral_q) <= ExactIntegralMax;
  // With the whole offset taken out at a gain change, I - O + dI stays inside 32 bits only
  // through the history of exits and bleeds, which the induction does not see, so we prove the
  // bled sum in its own 34-bit width.
  assign integral_sum_fits = !stage_valid_i[3] ||
      (fits_wide(integral_sum_exact) && fits_acc(integral_sum_unbled_exact));
  assign integral_clamped = !stage_valid_i[4] ||
      exact_t'(integral_new) == clamp(exact_t'(integral_sum_selected), ExactIntegralMin,
                                      ExactIntegralMax);
  assign pi_fits = !stage_valid_i[5] || (fits_acc(pi_new_exact) && fits_acc(pi_old_exact));
  assign sum_fits = !stage_valid_i[6] ||
      (fits_acc(sum_new_exact) && fits_acc(sum_old_exact) && fits_acc(sum_preload_exact));

`ifdef FORMAL
  // Samples come every 16 clocks or more
  localparam int unsigned SampleGap = SampleSpacing - 1;
  logic init_q = 1'b1;
  logic [4:0] since_sample_q = '0;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (entry_i) since_sample_q <= '0;
    else if (since_sample_q != '1) since_sample_q <= since_sample_q + 5'd1;
  end

  // The shared product is cut to a free value in the harness. Every real product fits in
  // the width of the old Kp x and Ki x products, so we allow exactly that range.
  always_comb begin
    assume (rst_ni == !init_q);
    if (entry_i) assume (since_sample_q >= 5'(SampleGap));
    assume (product_q == ProductW'($signed(product_q[SampleProductW-1:0])));
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_integral_in_range : assert (integral_in_range);
      p_integral_sum_fits : assert (integral_sum_fits);
      p_integral_clamped : assert (integral_clamped);
      p_pi_fits : assert (pi_fits);
      p_sum_fits : assert (sum_fits);
    end
  end
`else
  `BVR_ASSERT(p_integral_in_range, integral_in_range)
  `BVR_ASSERT(p_integral_sum_fits, stage_valid_i[3] |-> fits_wide(integral_sum_exact) &&
              fits_acc(integral_sum_unbled_exact))
  `BVR_ASSERT(p_integral_clamped, integral_clamped)
  `BVR_ASSERT(p_pi_fits, stage_valid_i[5] |-> fits_acc(pi_new_exact) && fits_acc(pi_old_exact))
  `BVR_ASSERT(p_sum_fits, stage_valid_i[6] |-> fits_acc(sum_new_exact) &&
              fits_acc(sum_old_exact) && fits_acc(sum_preload_exact))
`endif

endmodule

bind bvr_comp_pid bvr_compensator_props u_formal_props (.*);
