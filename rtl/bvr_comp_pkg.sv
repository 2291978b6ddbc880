// Types and helpers shared by the compensator modules
package bvr_comp_pkg;

  import bvr_pkg::*;

  // Widths
  localparam int unsigned IntW = AccW - AccFracW;
  localparam int unsigned WideW = AccW + 2;
  localparam int unsigned WideIntW = WideW - AccFracW;
  localparam int unsigned DifferenceW = DecW + 1;
  localparam int unsigned DifferenceProductW = CoefW + 1 + DifferenceW;
  localparam int unsigned DerivativeSumW = DifferenceProductW - (KdFracW - DerivFracW + 2) + 1;
  localparam int unsigned PipelineStages = 8;

  // Integrator and offset clamp, plus or minus 2^30
  localparam acc_t IntegralMax = acc_t'((64'sd1 <<< (AccW - 2)) - 1);
  localparam acc_t IntegralMin = acc_t'(-(64'sd1 <<< (AccW - 2)));

  typedef enum logic [2:0] {
    UPDATE_NORMAL  = 3'd0,
    UPDATE_STOPPED = 3'd1,
    UPDATE_HELD    = 3'd2,
    UPDATE_EXIT    = 3'd3,
    UPDATE_START   = 3'd4,
    UPDATE_SWAP    = 3'd5
  } update_kind_e;

  typedef logic signed [IntW-1:0] int_t;
  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [WideIntW-1:0] wide_int_t;
  typedef logic signed [DifferenceW-1:0] difference_t;
  typedef logic signed [DerivW-1:0] deriv_t;
  typedef logic signed [DerivativeSumW-1:0] deriv_sum_t;

  typedef struct packed {
    duty_t u_min;
    duty_t u_max;
  } limits_t;

  // Derivative span, the samples that dx reaches back, for each gain shift
  localparam int unsigned SpanMax = 4;
  localparam int unsigned SpanSelW = $clog2(SpanMax);

  typedef logic [SpanSelW-1:0] span_sel_t;

  // Index of the sample that dx reaches back to, span minus 1
  function automatic span_sel_t derivative_span_sel(gain_shift_t shift);
    return shift >= 2'd2 ? span_sel_t'(SpanMax - 1) : span_sel_t'(0);
  endfunction

  // The part of the gain shift that the span leaves to Kd
  function automatic gain_shift_t derivative_shift(gain_shift_t shift);
    unique case (shift)
      2'd1, 2'd3: return gain_shift_t'(1);
      default: return gain_shift_t'(0);
    endcase
  endfunction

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

  function automatic acc_t sat_integral(wide_t value);
    if (value > WideW'(IntegralMax)) begin
      return IntegralMax;
    end else if (value < WideW'(IntegralMin)) begin
      return IntegralMin;
    end
    return acc_t'(value);
  endfunction

endpackage
