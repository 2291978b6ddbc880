// PID datapath of the compensator
//
// Adds P, the integrator and the derivative with conditional integration and
// clamps the sum to the output limits. One multiplier serves Ki x in the
// clock after entry, vref kff for the start target in the next, and Kp x in
// the one after, each product just in time for its first use. Where a
// decision needs a sum that is not known yet, both candidates are formed side
// by side and one is picked later. I is written back at stage 8.
module bvr_comp_pid
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               entry_i,
    input  dec_t               x_i,
    input  coef_t              kp_i,
    input  coef_t              ki_i,
    input  coef_t              kff_i,
    input  vref_t              vref_i,
    input  logic         [8:1] stage_valid_i,
    input  update_kind_e       kind_i,
    input  limits_t            limits_i,
    input  wide_t              integral_base_i,
    input  wide_t              integral_true_i,
    input  logic               offset_dropped_i,
    input  acc_t               integral_preload_i,
    input  deriv_t             derivative_i,
    output acc_t               integral_o,
    output duty_t              feedforward_o,
    output acc_t               proportional_o,
    output duty_t              u_o,
    output logic               sat_high_o,
    output logic               sat_low_o
);

  `include "bvr_assert.svh"

  localparam int unsigned OperandW = CoefW + 1;
  localparam int unsigned ValueW = VrefW + 1;
  localparam int unsigned ProductW = OperandW + ValueW;
  localparam int unsigned ProportionalShift = AccFracW - KpFracW - 2;
  localparam int unsigned IntegralShift = KiFracW + 2 - AccFracW;
  localparam int unsigned DerivativeShift = AccFracW - DerivFracW;
  localparam int IntegralRound = 1 << (IntegralShift - 1);

  acc_t integral_q;

  // Shared multiplier, Ki x, then vref kff, then Kp x
  coef_t kp_q;
  coef_t kff_q;
  vref_t vref_q;
  dec_t x_q;
  logic signed [OperandW-1:0] coef_operand_q;
  logic signed [ValueW-1:0] value_operand_q;
  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_q <= '0;
      kff_q <= '0;
      vref_q <= '0;
      x_q <= '0;
      coef_operand_q <= '0;
      value_operand_q <= '0;
    end else if (entry_i) begin
      kp_q <= kp_i;
      kff_q <= kff_i;
      vref_q <= vref_i;
      x_q <= x_i;
      coef_operand_q <= $signed({1'b0, ki_i});
      value_operand_q <= ValueW'(x_i);
    end else if (stage_valid_i[1]) begin
      coef_operand_q  <= $signed({1'b0, kff_q});
      value_operand_q <= $signed({1'b0, vref_q});
    end else if (stage_valid_i[2]) begin
      coef_operand_q  <= $signed({1'b0, kp_q});
      value_operand_q <= ValueW'(x_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else if (stage_valid_i[1] || stage_valid_i[2] || stage_valid_i[3]) begin
      product_q <= ProductW'(coef_operand_q) * ProductW'(value_operand_q);
    end
  end

  // Stage 2: integrator step
  logic signed [ProductW-1:0] integral_rounded;
  acc_t integral_step_q;

  assign integral_rounded = product_q + ProductW'(IntegralRound);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_step_q <= '0;
    end else if (stage_valid_i[2]) begin
      integral_step_q <= acc_t'(integral_rounded) >>> IntegralShift;
    end
  end

  // Stage 3: integrator sums, with and without the bleed
  wide_t integral_sum;
  wide_t integral_sum_unbled;
  wide_t integral_sum_q;
  wide_t integral_sum_unbled_q;

  assign integral_sum = integral_base_i + WideW'(integral_step_q);
  assign integral_sum_unbled = WideW'(integral_q) + WideW'(integral_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_sum_q <= '0;
      integral_sum_unbled_q <= '0;
    end else if (stage_valid_i[3]) begin
      integral_sum_q <= integral_sum;
      integral_sum_unbled_q <= integral_sum_unbled;
    end
  end

  // Stage 4: P, the integrator clamps and the held sum
  acc_t  proportional;
  wide_t integral_sum_selected;
  acc_t  integral_new;
  acc_t  integral_kept;
  acc_t  proportional_q;
  acc_t  integral_new_q;
  acc_t  integral_kept_q;
  wide_t held_sum_q;

  assign proportional = acc_t'(product_q) <<< ProportionalShift;
  assign integral_sum_selected = offset_dropped_i ? integral_sum_unbled_q : integral_sum_q;
  assign integral_new = sat_integral(integral_sum_selected);
  assign integral_kept = offset_dropped_i ? integral_q : sat_integral(integral_base_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proportional_q  <= '0;
      integral_new_q  <= '0;
      integral_kept_q <= '0;
      held_sum_q <= '0;
    end else if (stage_valid_i[4]) begin
      held_sum_q <= integral_true_i + (proportional > 0 ? WideW'(proportional) : '0);
      proportional_q  <= proportional;
      integral_new_q  <= integral_new;
      integral_kept_q <= integral_kept;
    end
  end

  // Stage 5: P + I, new and old, and the held duty
  acc_t pi_new;
  acc_t pi_old;
  acc_t pi_new_q;
  acc_t pi_old_q;
  duty_t held_duty_q;

  assign pi_new = proportional_q + integral_new_q;
  assign pi_old = proportional_q + integral_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_new_q <= '0;
      pi_old_q <= '0;
      held_duty_q <= '0;
    end else if (stage_valid_i[5]) begin
      pi_new_q <= pi_new;
      pi_old_q <= pi_old;
      held_duty_q <= sat_duty(int_t'(sat_integral(held_sum_q) >>> AccFracW), limits_i.u_min,
                              limits_i.u_max);
    end
  end

  // Stage 6: full sums
  acc_t derivative_aligned;
  acc_t sum_new;
  acc_t sum_old;
  acc_t sum_preload;
  acc_t sum_new_q;
  acc_t sum_old_q;
  acc_t sum_preload_q;

  assign derivative_aligned = acc_t'(derivative_i) <<< DerivativeShift;
  assign sum_new = pi_new_q + derivative_aligned;
  assign sum_old = pi_old_q + derivative_aligned;
  assign sum_preload = proportional_q + integral_preload_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_new_q <= '0;
      sum_old_q <= '0;
      sum_preload_q <= '0;
    end else if (stage_valid_i[6]) begin
      sum_new_q <= sum_new;
      sum_old_q <= sum_old;
      sum_preload_q <= sum_preload;
    end
  end

  // Stage 7: conditional integration
  int_t sum_new_int;
  logic integral_frozen;
  logic preload;
  acc_t sum_final;
  acc_t integral_final;
  acc_t sum_final_q;
  acc_t integral_final_q;

  assign sum_new_int = int_t'(sum_new_q >>> AccFracW);
  assign integral_frozen =
      (sum_new_int > int_t'({1'b0, limits_i.u_max}) && integral_step_q > 0) ||
      (sum_new_int < int_t'({1'b0, limits_i.u_min}) && integral_step_q < 0);
  assign preload = kind_i inside {UPDATE_EXIT, UPDATE_START, UPDATE_SWAP};

  always_comb begin
    if (preload) begin
      sum_final = sum_preload_q;
      integral_final = integral_preload_i;
    end else if (integral_frozen) begin
      sum_final = sum_old_q;
      integral_final = integral_kept_q;
    end else begin
      sum_final = sum_new_q;
      integral_final = integral_new_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_final_q <= '0;
      integral_final_q <= '0;
    end else if (stage_valid_i[7]) begin
      sum_final_q <= sum_final;
      integral_final_q <= integral_final;
    end
  end

  // Stage 8: output limits and write-back
  int_t  sum_int;
  duty_t u;
  logic  sat_high;
  logic  sat_low;

  assign sum_int = int_t'(sum_final_q >>> AccFracW);

  always_comb begin
    u = sat_duty(sum_int, limits_i.u_min, limits_i.u_max);
    sat_high = sum_int > int_t'({1'b0, limits_i.u_max});
    sat_low = sum_int < int_t'({1'b0, limits_i.u_min});
    if (kind_i == UPDATE_STOPPED) begin
      u = '0;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end else if (kind_i == UPDATE_HELD) begin
      // The loop's own I - O plus a positive P. A negative P is left out because at the exit of
      // a short STEP it hands back below I - O while the load step is still uncovered.
      u = held_duty_q;
      sat_high = 1'b0;
      sat_low = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_q <= '0;
    end else if (stage_valid_i[8]) begin
      unique case (kind_i)
        UPDATE_STOPPED: integral_q <= '0;
        UPDATE_HELD: integral_q <= integral_q;
        default: integral_q <= integral_final_q;
      endcase
    end
  end

  assign integral_o = integral_q;

  // The shared product holds vref kff only in stage 3 and Kp x only in stage 4, which is
  // where the hand-back control reads these two.
  assign feedforward_o = duty_t'(product_q >> KffFracW);
  assign proportional_o = proportional;
  assign u_o = u;
  assign sat_high_o = sat_high;
  assign sat_low_o = sat_low;

  // Assertions
`ifndef SYNTHESIS
  // Exact sums, to show that the 32-bit ones never wrap
  wide_t pi_new_exact;
  wide_t pi_old_exact;
  wide_t sum_new_exact;
  wide_t sum_old_exact;
  wide_t sum_preload_exact;

  assign pi_new_exact = WideW'(proportional_q) + WideW'(integral_new_q);
  assign pi_old_exact = WideW'(proportional_q) + WideW'(integral_kept_q);
  assign sum_new_exact = WideW'(pi_new_q) + WideW'(derivative_aligned);
  assign sum_old_exact = WideW'(pi_old_q) + WideW'(derivative_aligned);
  assign sum_preload_exact = WideW'(proportional_q) + WideW'(integral_preload_i);
`endif

  `BVR_ASSERT(a_integral_range, integral_q >= IntegralMin && integral_q <= IntegralMax)
  `BVR_ASSERT(a_integral_saturates,
              stage_valid_i[4] |-> (integral_new < 0) == (integral_sum_selected < WideW'(0)))
  `BVR_ASSERT(a_integral_kept_saturates, stage_valid_i[4] && !offset_dropped_i
              |-> (integral_kept < 0) == (integral_base_i < WideW'(0)))
  `BVR_ASSERT(a_integral_sum_fits,
              stage_valid_i[3] |-> integral_sum == WideW'(acc_t'(integral_sum)))
  `BVR_ASSERT(a_unbled_sum_fits,
              stage_valid_i[3] |-> integral_sum_unbled == WideW'(acc_t'(integral_sum_unbled)))
  `BVR_ASSERT(a_pi_fits,
              stage_valid_i[5] |-> pi_new_exact == WideW'(pi_new) && pi_old_exact == WideW'(pi_old))
  `BVR_ASSERT(a_sum_fits, stage_valid_i[6] |->
              sum_new_exact == WideW'(sum_new) && sum_old_exact == WideW'(sum_old))
  `BVR_ASSERT(a_preload_sum_fits, stage_valid_i[6] |-> sum_preload_exact == WideW'(sum_preload))
  `BVR_ASSERT(a_duty_in_limits, stage_valid_i[8] && kind_i == UPDATE_NORMAL &&
              limits_i.u_min <= limits_i.u_max |-> u >= limits_i.u_min && u <= limits_i.u_max)
  `BVR_ASSERT(a_held_in_limits, stage_valid_i[8] && kind_i == UPDATE_HELD &&
              limits_i.u_min <= limits_i.u_max |-> u >= limits_i.u_min && u <= limits_i.u_max)

endmodule
