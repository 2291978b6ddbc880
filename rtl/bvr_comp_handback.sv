// Preload and hand-back control of the compensator
//
// Picks the preload target of an exit, start or swap update and turns it into
// the integrator value I = u_target << 16 - P. It also keeps the hand-back
// offset O that an exit preload leaves in the integrator. A normal update
// gets I - B from here, with B = O >>> 2, or B = O on the first update under
// a new gain shift, unless that bleed would carry the integrator past a limit,
// in which case the offset is dropped.
module bvr_comp_handback
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic         [8:2] stage_valid_i,
    input  update_kind_e       kind_i,
    input  logic               shift_changed_i,
    input  limits_t            limits_i,
    input  acc_t               integral_i,
    input  duty_t              u_prev_i,
    input  duty_t              feedforward_i,
    input  acc_t               proportional_i,
    output wide_t              integral_base_o,
    output wide_t              integral_true_o,
    output logic               offset_dropped_o,
    output acc_t               integral_preload_o
);

  `include "bvr_assert.svh"

  acc_t  offset_q;

  // Stage 2: bleed, read from the state like the integrator
  // The offset cancels the P of the exit under the old gain shift, so a new shift takes it out
  // whole. The select comes from an entry register and only adds a mux ahead of the subtract.
  acc_t  bleed;
  wide_t integral_base_q;
  wide_t integral_true_q;
  acc_t  offset_bled_q;

  assign bleed = shift_changed_i ? offset_q : offset_q >>> HandbackShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_base_q <= '0;
      integral_true_q <= '0;
      offset_bled_q   <= '0;
    end else if (stage_valid_i[2]) begin
      integral_base_q <= WideW'(integral_i) - WideW'(bleed);
      integral_true_q <= WideW'(integral_i) - WideW'(offset_q);
      offset_bled_q   <= offset_q - bleed;
    end
  end

  // Stage 3: offset drop and preload target
  // The drop fires when the bleed heads for a loop integrator I - O past a limit.
  wide_int_t integral_true_int;
  logic offset_dropped;
  logic offset_dropped_q;
  duty_t target;
  duty_t target_q;

  assign integral_true_int = wide_int_t'(integral_true_q >>> AccFracW);
  assign offset_dropped =
      (integral_true_int > wide_int_t'({1'b0, limits_i.u_max}) && offset_q < 0) ||
      (integral_true_int < wide_int_t'({1'b0, limits_i.u_min}) && bleed > 0);

  always_comb begin
    unique case (kind_i)
      UPDATE_EXIT, UPDATE_SWAP:
      target = sat_duty(int_t'({1'b0, u_prev_i}), limits_i.u_min, limits_i.u_max);
      UPDATE_START: target = sat_duty(int_t'(feedforward_i), limits_i.u_min, limits_i.u_max);
      default: target = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_dropped_q <= 1'b0;
      target_q <= '0;
    end else if (stage_valid_i[3]) begin
      offset_dropped_q <= offset_dropped;
      target_q <= target;
    end
  end

  // Stage 4: preload difference
  wide_t target_scaled;
  wide_t preload_difference_q;

  assign target_scaled = WideW'($signed({1'b0, target_q})) <<< AccFracW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preload_difference_q <= '0;
    end else if (stage_valid_i[4]) begin
      preload_difference_q <= target_scaled - WideW'(proportional_i);
    end
  end

  // Stage 5: preload integrator
  acc_t integral_preload;
  acc_t integral_preload_q;

  assign integral_preload = sat_integral(preload_difference_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_preload_q <= '0;
    end else if (stage_valid_i[5]) begin
      integral_preload_q <= integral_preload;
    end
  end

  // Stage 6: offset that an exit preload leaves in the integrator
  wide_t offset_difference_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_difference_q <= '0;
    end else if (stage_valid_i[6]) begin
      offset_difference_q <= WideW'(integral_preload_q) - integral_true_q;
    end
  end

  // Stage 7: new offset
  acc_t offset_final;
  acc_t offset_final_q;

  always_comb begin
    unique case (kind_i)
      UPDATE_EXIT: offset_final = sat_integral(offset_difference_q);
      UPDATE_SWAP: offset_final = offset_q;
      UPDATE_START: offset_final = '0;
      default: offset_final = offset_dropped_q ? '0 : offset_bled_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_final_q <= '0;
    end else if (stage_valid_i[7]) begin
      offset_final_q <= offset_final;
    end
  end

  // Stage 8: write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (stage_valid_i[8]) begin
      unique case (kind_i)
        UPDATE_STOPPED: offset_q <= '0;
        UPDATE_HELD: offset_q <= offset_q;
        default: offset_q <= offset_final_q;
      endcase
    end
  end

  assign integral_base_o = integral_base_q;
  assign integral_true_o = integral_true_q;
  assign offset_dropped_o = offset_dropped_q;
  assign integral_preload_o = integral_preload_q;

  // Assertions
  `BVR_ASSERT(a_offset_range, offset_q >= IntegralMin && offset_q <= IntegralMax)
  `BVR_ASSERT(a_offset_saturates, stage_valid_i[7] && kind_i == UPDATE_EXIT
              |-> (offset_final < 0) == (offset_difference_q < WideW'(0)))
  `BVR_ASSERT(a_preload_no_clamp,
              stage_valid_i[5] |-> integral_preload == acc_t'(preload_difference_q))
  `BVR_ASSERT(a_offset_drop_clears, stage_valid_i[7] && kind_i == UPDATE_NORMAL &&
              offset_dropped_q |-> offset_final == '0)
  `BVR_ASSERT(a_offset_out_whole, stage_valid_i[7] && kind_i == UPDATE_NORMAL && shift_changed_i
              |-> offset_final == '0)

endmodule
