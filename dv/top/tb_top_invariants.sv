// Whole-block invariants, checked in every top-level test
module tb_top_invariants
  import bvr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumPhases-1:0] pwm_i,
    input logic                 fault_i,
    input logic                 x_valid_i,
    input logic                 run_i,
    input logic                 hold_i,
    input logic                 bank_i,
    input logic                 duty_valid_i,
    input duty_t                duty_i,
    input fast_mode_e           mode_i
);

  // Limits in force, kept up to date by any test that writes them
  int u_min = int'(CfgDefault.comp.u_min);
  int u_max = int'(CfgDefault.comp.u_max);

  int unsigned error_count = 0;
  string first_error = "";
  longint unsigned exits_checked = 0;
  longint unsigned swaps_checked = 0;
  longint unsigned exits_exempt = 0;
  longint unsigned fault_clocks = 0;
  int largest_step = 0;

  function automatic void flag(input string text);
    error_count++;
    if (first_error == "") first_error = text;
    if (error_count <= 10) $display("%t invariants: %s", $time, text);
  endfunction

  // No rising PWM edge while a fault is latched
  logic [NumPhases-1:0] pwm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pwm_q <= '0;
    else pwm_q <= pwm_i;
  end

  always @(posedge clk_i) if (rst_ni && fault_i === 1'b1) fault_clocks++;

  fault_no_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_i |-> (pwm_i & ~pwm_q) == '0)
  else flag($sformatf("PWM rising edge while fault_o is high (pwm %b, before %b)", pwm_i, pwm_q));

  // Update kinds, decided from the compensator inputs at each entry clock
  typedef enum logic [2:0] {
    KIND_STOPPED,
    KIND_HELD,
    KIND_EXIT,
    KIND_START,
    KIND_SWAP,
    KIND_NORMAL
  } update_kind_e;

  typedef struct {
    update_kind_e kind;
    bit exempt;
  } pending_update_t;

  pending_update_t pending[$];
  bit hold_seen = 1'b0;
  bit previous_held = 1'b0;
  bit previous_bank = 1'b0;
  bit start_pending = 1'b1;
  int previous_u = 0;

  // Result of the last output strobe, judged one clock later
  bit judge_q = 1'b0;
  update_kind_e judged_kind_q = KIND_NORMAL;
  int step_q = 0;
  int duty_q = 0;
  int before_q = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    pending_update_t entry;
    int step;

    if (!rst_ni) begin
      pending.delete();
      hold_seen = 1'b0;
      previous_held = 1'b0;
      previous_bank = 1'b0;
      start_pending = 1'b1;
      previous_u = 0;
      judge_q <= 1'b0;
    end else begin
      if (hold_i === 1'b1) hold_seen = 1'b1;

      // Entry
      if (x_valid_i === 1'b1) begin
        entry.exempt = 1'b0;
        if (run_i !== 1'b1) begin
          entry.kind = KIND_STOPPED;
          start_pending = 1'b1;
        end else if (hold_i === 1'b1) begin
          entry.kind = KIND_HELD;
          start_pending = 1'b0;
        end else if (previous_held || hold_seen) begin
          entry.kind = KIND_EXIT;
          start_pending = 1'b0;
        end else if (start_pending) begin
          entry.kind = KIND_START;
          start_pending = 1'b0;
        end else if (bank_i !== previous_bank) begin
          entry.kind = KIND_SWAP;
        end else begin
          entry.kind = KIND_NORMAL;
        end

        // A limit written during a hold can leave the previous u outside the
        // new range, and then the preload is clamped, so it is not judged
        entry.exempt = previous_u < u_min || previous_u > u_max;
        previous_held = entry.kind == KIND_HELD;
        previous_bank = bank_i;
        hold_seen = 1'b0;
        pending.push_back(entry);
      end

      // Output
      judge_q <= 1'b0;
      if (duty_valid_i === 1'b1) begin
        if (pending.size() == 0) begin
          flag("duty strobe with no update entered");
        end else begin
          entry = pending.pop_front();
          step  = int'(duty_i) - previous_u;
          if (step < 0) step = -step;
          if (entry.kind inside {KIND_EXIT, KIND_SWAP}) begin
            if (entry.exempt) begin
              exits_exempt++;
            end else begin
              judge_q <= 1'b1;
              if (step > largest_step) largest_step = step;
              if (entry.kind == KIND_EXIT) exits_checked++;
              else swaps_checked++;
            end
          end
          judged_kind_q <= entry.kind;
          step_q <= step;
          duty_q <= int'(duty_i);
          before_q <= previous_u;
          previous_u = int'(duty_i);
        end
      end
    end
  end

  // At most 1 LSB at every exit and swap preload
  preload_bumpless :
  assert property (@(posedge clk_i) disable iff (!rst_ni) judge_q |-> step_q <= 1)
  else
    flag($sformatf(
         "%s preload moved u from %0d to %0d",
         judged_kind_q == KIND_EXIT ? "exit" : "swap",
         before_q,
         duty_q
         ));

  // Fast-mode exits at the DPWM input
  fast_mode_e mode_q = MODE_LINEAR;
  longint unsigned mode_exits = 0;

  always @(posedge clk_i) begin
    if (rst_ni && mode_q != MODE_LINEAR && mode_i == MODE_LINEAR) mode_exits++;
    mode_q <= mode_i;
  end

endmodule
