// Power sequencer. It walks the rail through OFF, SOFT_START, ON and SOFT_STOP
// from the enable pin and the OPERATION bit, and drops to FAULT whenever the
// protection latch is set. In SOFT_START we wait for a fresh error sample that
// shows the reference has caught up with the output (or has reached its target
// above it), then start the compensator and let the DPWM switch once the first
// update that ran with the compensator started comes out.
module bvr_power_seq
  import bvr_pkg::*;
(
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  seq_cfg_t    cfg_i,
    input  err_level_t  ov_level_i,
    input  logic        en_i,
    input  logic        raw_valid_i,
    input  err_t        raw_data_i,
    input  ref_status_t ref_status_i,
    input  logic        fault_i,
    input  logic        duty_valid_i,
    output ref_cmd_e    ref_cmd_o,
    output logic        comp_run_o,
    output logic        switching_o,
    output logic        ov_arm_o,
    output logic        uv_arm_o,
    output logic        fault_clear_req_o,
    output logic        pgood_o,
    output seq_status_t status_o
);

  `include "bvr_assert.svh"

  // Bound for the first running output. Strobes may legally be spaced up to
  // the largest ADC-lost setting, so four of them can take 4 x 256 clocks.
  localparam int unsigned MaxStrobeSpacing = 256;
  localparam int unsigned SwitchWatchClocks = DecimFactor * MaxStrobeSpacing + CompLatency + 1;
  localparam int unsigned RunAgeW = $clog2(SwitchWatchClocks + 1);

  typedef logic [RunAgeW-1:0] run_age_t;
  typedef logic signed [ErrW:0] wide_err_t;

  seq_state_e state_q, state_d;
  skip_t skip_left_q, skip_left_d;
  logic ramp_restarted_q, ramp_restarted_d;
  logic comp_run_q, comp_run_d;
  run_age_t run_age_q, run_age_d;
  logic switching_q, switching_d;
  logic ov_armed_q, ov_armed_d;

  logic enabled;
  logic at_target;
  logic fresh_sample;
  wide_err_t neg_err;
  logic inside_ov;
  logic switch_on;
  logic start_entry;
  logic keep_running;
  logic first_running_duty;

  assign enabled = en_i & cfg_i.operation;

  // The reference status can still show the previous ramp for a clock or two
  // after SOFT_START entry, so at_target only counts once it has shown 0.
  assign at_target = ref_status_i.at_target & ramp_restarted_q;

  // Switch-on decision
  assign fresh_sample = (state_q == SEQ_SOFT_START) && raw_valid_i && (skip_left_q == '0);
  assign neg_err = -wide_err_t'(raw_data_i);
  assign inside_ov = neg_err <= $signed({2'b00, ov_level_i});
  assign switch_on = fresh_sample && !comp_run_q &&
      (!raw_data_i[ErrW-1] || (ov_armed_q && inside_ov));

  // State transitions
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SEQ_OFF: begin
        if (enabled) state_d = SEQ_SOFT_START;
      end
      SEQ_SOFT_START: begin
        if (!enabled) state_d = comp_run_q ? SEQ_SOFT_STOP : SEQ_OFF;
        else if (switching_q && at_target) state_d = SEQ_ON;
      end
      SEQ_ON: begin
        if (!enabled) state_d = SEQ_SOFT_STOP;
      end
      SEQ_SOFT_STOP: begin
        if (enabled) state_d = SEQ_SOFT_START;
        else if (ref_status_i.vref == '0) state_d = SEQ_OFF;
      end
      SEQ_FAULT: begin
        if (!fault_i) state_d = SEQ_OFF;
      end
      default: state_d = SEQ_OFF;
    endcase
    if (fault_i) state_d = SEQ_FAULT;
  end

  assign start_entry  = (state_d == SEQ_SOFT_START) && (state_q != SEQ_SOFT_START);
  assign keep_running = !start_entry && (state_d inside {SEQ_SOFT_START, SEQ_ON, SEQ_SOFT_STOP});

  // Fresh-sample skip and ramp restart
  always_comb begin
    skip_left_d = skip_left_q;
    ramp_restarted_d = ramp_restarted_q;
    if (start_entry) begin
      skip_left_d = cfg_i.fresh_skip;
      ramp_restarted_d = 1'b0;
    end else if (state_q == SEQ_SOFT_START) begin
      if (raw_valid_i && (skip_left_q != '0)) skip_left_d = skip_left_q - 1'b1;
      if (ref_status_i.vref == '0) ramp_restarted_d = 1'b1;
    end
  end

  // Compensator run and switching
  assign first_running_duty = comp_run_q && duty_valid_i && (run_age_q >= RunAgeW'(CompLatency));

  always_comb begin
    comp_run_d  = comp_run_q | switch_on;
    switching_d = switching_q | first_running_duty;
    if (!keep_running) begin
      comp_run_d  = 1'b0;
      switching_d = 1'b0;
    end

    run_age_d = '0;
    if (comp_run_q) begin
      run_age_d = run_age_q;
      if (run_age_q != RunAgeW'(SwitchWatchClocks)) run_age_d = run_age_q + 1'b1;
    end
  end

  // OV arming
  always_comb begin
    unique case (state_d)
      SEQ_SOFT_START: ov_armed_d = !start_entry && (ov_armed_q || switch_on || at_target);
      SEQ_ON, SEQ_SOFT_STOP: ov_armed_d = 1'b1;
      SEQ_FAULT: ov_armed_d = ov_armed_q;
      default: ov_armed_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_OFF;
      skip_left_q <= '0;
      ramp_restarted_q <= 1'b0;
      comp_run_q <= 1'b0;
      run_age_q <= '0;
      switching_q <= 1'b0;
      ov_armed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      skip_left_q <= skip_left_d;
      ramp_restarted_q <= ramp_restarted_d;
      comp_run_q <= comp_run_d;
      run_age_q <= run_age_d;
      switching_q <= switching_d;
      ov_armed_q <= ov_armed_d;
    end
  end

  // Outputs
  always_comb begin
    unique case (state_q)
      SEQ_SOFT_START: ref_cmd_o = REF_SOFT_START;
      SEQ_ON: ref_cmd_o = REF_TRACK;
      SEQ_SOFT_STOP: ref_cmd_o = REF_SOFT_STOP;
      SEQ_FAULT: ref_cmd_o = REF_HOLD;
      default: ref_cmd_o = REF_ZERO;
    endcase
  end

  assign comp_run_o = comp_run_q;
  assign switching_o = switching_q;
  assign ov_arm_o = ov_armed_q;
  assign uv_arm_o = (state_q == SEQ_ON);
  assign fault_clear_req_o = (state_q == SEQ_FAULT) && !enabled;

  // The latch rises one clock before the state shows FAULT. Gating with it
  // keeps pgood and fault from being high together at the pins.
  assign pgood_o = (state_q == SEQ_ON) && !fault_i;

  assign status_o = '{
          state: state_q,
          switching: switching_q,
          ov_armed: ov_armed_q,
          uv_armed: uv_arm_o
      };

  // Assertions
  `BVR_ASSERT(a_state_legal,
              state_q inside {SEQ_OFF, SEQ_SOFT_START, SEQ_ON, SEQ_SOFT_STOP, SEQ_FAULT})
  `BVR_ASSERT(a_switching_states,
              switching_q |-> (state_q inside {SEQ_SOFT_START, SEQ_ON, SEQ_SOFT_STOP}))
  `BVR_ASSERT(a_switching_needs_run, switching_q |-> comp_run_q)
  `BVR_ASSERT(a_pgood_only_on, pgood_o |-> (state_q == SEQ_ON))
  `BVR_ASSERT(a_run_starts_switching,
              !(comp_run_q && !switching_q && (run_age_q == RunAgeW'(SwitchWatchClocks))))
  `BVR_ASSERT(a_uv_only_on, uv_arm_o |-> ov_armed_q)
  `BVR_ASSERT_KNOWN(a_outputs_known, {ref_cmd_o, comp_run_o, switching_o, ov_arm_o, uv_arm_o,
                                      fault_clear_req_o, pgood_o})

  logic unused_inputs;
  assign unused_inputs = ^{ref_status_i.target, ref_status_i.moving, ref_status_i.vid_range_error};

endmodule
