// Two PID coefficient banks with a cycle-aligned swap
//
// A swap request waits for the first cycle start strictly after it and the
// active bank toggles in the following clock. Writes go to the inactive
// bank only, so the bank the compensator reads never changes under it.
module bvr_coef_bank
  import bvr_pkg::*;
(
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              cycle_start_i,
    input  logic              swap_req_i,
    input  logic              coef_wr_valid_i,
    input  coef_write_t       coef_wr_i,
    output logic              coef_wr_done_o,
    output logic              coef_wr_refused_o,
    output logic              active_bank_o,
    output pid_coef_t   [1:0] bank_coef_o
);

  `include "bvr_assert.svh"

  logic active_q, active_d;
  logic swap_pending_q, swap_pending_d;
  logic wr_done_q, wr_done_d;
  logic wr_refused_q, wr_refused_d;
  pid_coef_t [1:0] bank_q, bank_d;

  // Swap
  always_comb begin
    active_d = active_q;
    swap_pending_d = swap_pending_q | swap_req_i;
    if (cycle_start_i && swap_pending_q) begin
      active_d = ~active_q;
      swap_pending_d = swap_req_i;
    end
  end

  // Writes, judged against the bank active in this clock
  logic wr_accept;
  assign wr_accept = coef_wr_valid_i && (coef_wr_i.bank != active_q);

  always_comb begin
    bank_d = bank_q;
    wr_done_d = wr_accept;
    wr_refused_d = coef_wr_valid_i && !wr_accept;
    if (wr_accept) begin
      unique case (coef_wr_i.sel)
        COEF_KP: bank_d[coef_wr_i.bank].kp = coef_wr_i.data;
        COEF_KI: bank_d[coef_wr_i.bank].ki = coef_wr_i.data;
        COEF_KD: bank_d[coef_wr_i.bank].kd = coef_wr_i.data;
        COEF_KF: bank_d[coef_wr_i.bank].kf = coef_wr_i.data;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      swap_pending_q <= 1'b0;
      wr_done_q <= 1'b0;
      wr_refused_q <= 1'b0;
      bank_q <= {PidCoefDefault, PidCoefDefault};
    end else begin
      active_q <= active_d;
      swap_pending_q <= swap_pending_d;
      wr_done_q <= wr_done_d;
      wr_refused_q <= wr_refused_d;
      bank_q <= bank_d;
    end
  end

  assign active_bank_o = active_q;
  assign bank_coef_o = bank_q;
  assign coef_wr_done_o = wr_done_q;
  assign coef_wr_refused_o = wr_refused_q;

  // Assertions
  `BVR_ASSERT_KNOWN(a_swap_req_known, swap_req_i)
  `BVR_ASSERT_KNOWN(a_cycle_start_known, cycle_start_i)
  `BVR_ASSERT_KNOWN(a_wr_valid_known, coef_wr_valid_i)
  `BVR_ASSERT(a_wr_known, coef_wr_valid_i |-> !$isunknown(coef_wr_i))
  `BVR_ASSERT(a_wr_one_answer, !(coef_wr_done_o && coef_wr_refused_o))
  `BVR_ASSERT(a_wr_answer, (coef_wr_done_o || coef_wr_refused_o) == $past(coef_wr_valid_i))
  `BVR_ASSERT(a_swap_at_cycle_start, active_bank_o != $past(active_bank_o) |-> $past
                                     (cycle_start_i && swap_pending_q))
`ifndef SYNTHESIS
  pid_coef_t active_coef;
  assign active_coef = bank_q[active_q];
`endif

  `BVR_ASSERT(a_active_bank_stable, $past(active_q) == active_q |-> active_coef == $past
                                    (active_coef))

endmodule
