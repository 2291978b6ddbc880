// Derivative filter of the compensator
//
// Forms D = sat(round(Kf * D_prev) + round(Kd * dx)) on one multiplier, which
// takes Kd dx in the clock after entry and Kf D_prev in the clock after that.
// D is ready at stage 6, where the PID sum needs it, and is kept until the
// write-back at stage 8 loads or clears D_prev.
module bvr_comp_derivative
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              entry_i,
    input  coef_t             kd_i,
    input  coef_t             kf_i,
    input  difference_t       dx_i,
    input  logic        [5:1] stage_valid_i,
    input  logic              load_i,
    input  logic              clear_i,
    output deriv_t            derivative_o
);

  `include "bvr_assert.svh"

  localparam int unsigned OperandW = CoefW + 1;
  localparam int unsigned ProductW = OperandW + DerivW;
  localparam int unsigned FilterShift = KfFracW;
  localparam int unsigned DifferenceShift = KdFracW + 2 - DerivFracW;
  localparam int FilterRound = 1 << (FilterShift - 1);
  localparam int DifferenceRound = 1 << (DifferenceShift - 1);
  localparam deriv_t DerivativeMax = {1'b0, {(DerivW - 1) {1'b1}}};
  localparam deriv_t DerivativeMin = {1'b1, {(DerivW - 1) {1'b0}}};

  deriv_t derivative_prev_q;
  coef_t kf_q;

  // Shared multiplier, Kd dx then Kf D_prev
  logic signed [OperandW-1:0] coef_operand_q;
  deriv_t value_operand_q;
  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kf_q <= '0;
      coef_operand_q <= '0;
      value_operand_q <= '0;
    end else if (entry_i) begin
      kf_q <= kf_i;
      coef_operand_q <= $signed({1'b0, kd_i});
      value_operand_q <= DerivW'(dx_i);
    end else if (stage_valid_i[1]) begin
      coef_operand_q  <= $signed({1'b0, kf_q});
      value_operand_q <= derivative_prev_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else if (stage_valid_i[1] || stage_valid_i[2]) begin
      product_q <= ProductW'(coef_operand_q) * ProductW'(value_operand_q);
    end
  end

  // Rounding, the difference term one clock ahead of the filter term
  logic signed [DifferenceProductW-1:0] difference_rounded;
  logic signed [ProductW-1:0] filter_rounded;
  deriv_sum_t difference_term_q;
  deriv_sum_t filter_term_q;

  assign difference_rounded = DifferenceProductW'(product_q) + DifferenceProductW'(DifferenceRound);
  assign filter_rounded = product_q + ProductW'(FilterRound);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      difference_term_q <= '0;
      filter_term_q <= '0;
    end else begin
      if (stage_valid_i[2]) begin
        difference_term_q <= DerivativeSumW'(difference_rounded >>> DifferenceShift);
      end
      if (stage_valid_i[3]) begin
        filter_term_q <= DerivativeSumW'(filter_rounded >>> FilterShift);
      end
    end
  end

  // Sum and clamp
  deriv_sum_t derivative_sum;
  deriv_sum_t derivative_sum_q;
  deriv_t derivative;
  deriv_t derivative_q;

  assign derivative_sum = filter_term_q + difference_term_q;

  always_comb begin
    if (derivative_sum_q > DerivativeSumW'(DerivativeMax)) begin
      derivative = DerivativeMax;
    end else if (derivative_sum_q < DerivativeSumW'(DerivativeMin)) begin
      derivative = DerivativeMin;
    end else begin
      derivative = DerivW'(derivative_sum_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derivative_sum_q <= '0;
      derivative_q <= '0;
    end else begin
      if (stage_valid_i[4]) begin
        derivative_sum_q <= derivative_sum;
      end
      if (stage_valid_i[5]) begin
        derivative_q <= derivative;
      end
    end
  end

  assign derivative_o = derivative_q;

  // Write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derivative_prev_q <= '0;
    end else if (clear_i) begin
      derivative_prev_q <= '0;
    end else if (load_i) begin
      derivative_prev_q <= derivative_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic signed [DerivativeSumW+1:0] derivative_sum_exact;
  assign derivative_sum_exact = (DerivativeSumW + 2)'(filter_term_q)
      + (DerivativeSumW + 2)'(difference_term_q);
`endif

  `BVR_ASSERT(a_one_write, !(load_i && clear_i))
  `BVR_ASSERT(a_derivative_sum_fits,
              stage_valid_i[4] |-> derivative_sum_exact == (DerivativeSumW + 2)'(derivative_sum))
  `BVR_ASSERT(a_derivative_saturates,
              stage_valid_i[5] |-> (derivative < 0) == (derivative_sum_q < DerivativeSumW'(0)))

endmodule
