// Saturation properties of the compensator derivative, bound into bvr_comp_derivative
module bvr_comp_derivative_props
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic       [5:1] stage_valid_i,
    input deriv_sum_t       filter_term_q,
    input deriv_sum_t       difference_term_q,
    input deriv_sum_t       derivative_sum_q,
    input deriv_t           derivative
);

  `include "bvr_assert.svh"

  localparam int unsigned ExactW = DerivativeSumW + 2;

  typedef logic signed [ExactW-1:0] exact_t;

  localparam exact_t DerivativeSumMax = exact_t'((64'sd1 <<< (DerivativeSumW - 1)) - 1);
  localparam exact_t DerivativeSumMin = exact_t'(-(64'sd1 <<< (DerivativeSumW - 1)));
  localparam exact_t DerivativeMax = exact_t'((64'sd1 <<< (DerivW - 1)) - 1);
  localparam exact_t DerivativeMin = exact_t'(-(64'sd1 <<< (DerivW - 1)));

  function automatic exact_t clamp(exact_t value, exact_t low, exact_t high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  exact_t derivative_sum_exact;
  logic derivative_sum_fits;
  logic derivative_clamped;

  assign derivative_sum_exact = exact_t'(filter_term_q) + exact_t'(difference_term_q);
  assign derivative_sum_fits = !stage_valid_i[4] ||
      (derivative_sum_exact >= DerivativeSumMin && derivative_sum_exact <= DerivativeSumMax);
  assign derivative_clamped = !stage_valid_i[5] ||
      exact_t'(derivative) == clamp(exact_t'(derivative_sum_q), DerivativeMin, DerivativeMax);

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_derivative_sum_fits : assert (derivative_sum_fits);
      p_derivative_clamped : assert (derivative_clamped);
    end
  end
`else
  `BVR_ASSERT(p_derivative_sum_fits, derivative_sum_fits)
  `BVR_ASSERT(p_derivative_clamped, derivative_clamped)
`endif

endmodule

bind bvr_comp_derivative bvr_comp_derivative_props u_formal_props (.*);
