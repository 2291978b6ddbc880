// Unit testbench of bvr_power_seq
// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_power_seq;

  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int WatchdogClocks = 400_000;
  localparam int HistoryClocks = 64;
  localparam int AdcDelayClocks = 20;

  logic clk;
  logic rst_n;
  seq_cfg_t cfg;
  logic [7:0] ov_level;
  logic en;
  logic raw_valid;
  err_t raw_data;
  ref_status_t ref_status;
  logic fault;
  logic duty_valid;
  ref_cmd_e ref_cmd;
  logic comp_run;
  logic switching;
  logic ov_arm;
  logic uv_arm;
  logic clear_req;
  logic pgood;
  seq_status_t status;

  bvr_power_seq dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ov_level_i       (ov_level),
      .en_i             (en),
      .raw_valid_i      (raw_valid),
      .raw_data_i       (raw_data),
      .ref_status_i     (ref_status),
      .fault_i          (fault),
      .duty_valid_i     (duty_valid),
      .ref_cmd_o        (ref_cmd),
      .comp_run_o       (comp_run),
      .switching_o      (switching),
      .ov_arm_o         (ov_arm),
      .uv_arm_o         (uv_arm),
      .fault_clear_req_o(clear_req),
      .pgood_o          (pgood),
      .status_o         (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "bvr_tb_report.svh"

  // Reference generator stand-in: r restarts at SOFT_START entry, moves one
  // code every ramp_clocks clocks, and its status is one clock behind r, as
  // the real generator's output register is.
  int target;
  int ramp_clocks;
  int r;
  int ramp_count;
  ref_cmd_e last_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r = 0;
      ramp_count = 0;
      last_cmd = REF_ZERO;
      ref_status <= '0;
    end else begin
      ref_status.vref <= vref_t'(r);
      ref_status.target <= vref_t'(target);
      ref_status.at_target <= r == target;
      ramp_count = (ramp_count + 1) % ramp_clocks;
      unique case (ref_cmd)
        REF_ZERO: r = 0;
        REF_SOFT_START: begin
          if (last_cmd != REF_SOFT_START) r = 0;
          else if (ramp_count == 0 && r < target) r++;
          else if (ramp_count == 0 && r > target) r--;
        end
        REF_TRACK: begin
          if (r < target) r++;
          else if (r > target) r--;
        end
        REF_SOFT_STOP: if (ramp_count == 0 && r > 0) r--;
        default: ;
      endcase
      last_cmd = ref_cmd;
    end
  end

  // Plant stand-in: the output follows the DAC while the phases switch and
  // holds its pre-bias otherwise. The ADC returns vref - vout converted
  // AdcDelayClocks earlier, unless a test queues its own codes.
  int vout;
  int vref_history[HistoryClocks];
  int forced[$];
  int strobe_count;
  int strobe_phase;
  logic adc_on;

  function automatic int sat_err(int value);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  always @(posedge clk) begin
    for (int i = HistoryClocks - 1; i > 0; i--) vref_history[i] = vref_history[i-1];
    vref_history[0] = int'(ref_status.vref);
    if (rst_n && switching) vout = int'(ref_status.vref);
  end

  // Compensator stand-in: an update enters one clock after every fourth raw
  // strobe and its duty strobe comes CompLatency clocks later. Each entry
  // records the run period it entered in (0 when stopped).
  int run_period;
  int entry_clock[$];
  int entry_period[$];
  int stand_in_clock;
  logic [3:0] raw_in_group;
  logic x_valid;
  logic entry_run_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_in_group = 0;
      x_valid <= 1'b0;
      entry_clock.delete();
      entry_period.delete();
      run_period = 0;
      entry_run_now = 1'b0;
    end else begin
      stand_in_clock++;
      if (comp_run && !entry_run_now) run_period++;
      entry_run_now = comp_run;
      if (x_valid) begin
        entry_clock.push_back(stand_in_clock + CompLatency);
        entry_period.push_back(comp_run ? run_period : 0);
      end
      x_valid <= 1'b0;
      if (raw_valid) begin
        raw_in_group++;
        if (raw_in_group == DecimFactor) begin
          raw_in_group = 0;
          x_valid <= 1'b1;
        end
      end
    end
  end

  // Duty strobe and the period of its update, for the model below
  // With duty_manual set a test places the duty strobes itself.
  int duty_period;
  bit duty_manual;
  always @(posedge clk) begin
    #2;
    if (!duty_manual) begin
      duty_valid  = 1'b0;
      duty_period = 0;
    end
    if (!duty_manual && entry_clock.size() > 0 && entry_clock[0] == stand_in_clock + 1) begin
      void'(entry_clock.pop_front());
      duty_period = entry_period.pop_front();
      duty_valid  = 1'b1;
    end
  end

  // ADC strobes, every 16 clocks. Queued codes go to the first strobes of
  // SOFT_START, standing in for samples converted before the ramp restarted.
  int last_code;
  always @(posedge clk) begin
    #2;
    raw_valid = 1'b0;
    if (rst_n && adc_on) begin
      strobe_phase = (strobe_phase + 1) % SampleSpacing;
      if (strobe_phase == 0) begin
        raw_valid = 1'b1;
        if (forced.size() > 0 && status.state == SEQ_SOFT_START) last_code = forced.pop_front();
        else last_code = sat_err(vref_history[AdcDelayClocks] - vout);
        raw_data = err_t'(last_code);
        strobe_count++;
      end
    end
  end

  // Reference model of the sequencer, written from the sequencing rules
  seq_state_e m_state;
  int m_skip;
  bit m_ramp_zero_seen;
  bit m_run;
  int m_run_period;
  bit m_switching;
  bit m_ov_armed;

  function automatic bit m_running(seq_state_e state);
    return state inside {SEQ_SOFT_START, SEQ_ON, SEQ_SOFT_STOP};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    seq_state_e next;
    bit enabled;
    bit target_ok;
    bit fresh;
    bit turn_on;
    if (!rst_n) begin
      m_state = SEQ_OFF;
      m_skip = 0;
      m_ramp_zero_seen = 0;
      m_run = 0;
      m_run_period = 0;
      m_switching = 0;
      m_ov_armed = 0;
    end else begin
      enabled = en && cfg.operation;
      target_ok = ref_status.at_target && m_ramp_zero_seen;
      fresh = m_state == SEQ_SOFT_START && raw_valid && m_skip == 0;
      turn_on = fresh && !m_run &&
          (int'(raw_data) >= 0 || (m_ov_armed && -int'(raw_data) <= int'(ov_level)));

      next = m_state;
      if (fault) next = SEQ_FAULT;
      else begin
        case (m_state)
          SEQ_OFF: if (enabled) next = SEQ_SOFT_START;
          SEQ_SOFT_START: begin
            if (!enabled) next = m_run ? SEQ_SOFT_STOP : SEQ_OFF;
            else if (m_switching && target_ok) next = SEQ_ON;
          end
          SEQ_ON: if (!enabled) next = SEQ_SOFT_STOP;
          SEQ_SOFT_STOP: begin
            if (enabled) next = SEQ_SOFT_START;
            else if (ref_status.vref == 0) next = SEQ_OFF;
          end
          SEQ_FAULT: next = SEQ_OFF;
          default: fail("model state");
        endcase
      end

      if (next == SEQ_SOFT_START && m_state != SEQ_SOFT_START) begin
        m_skip = cfg.fresh_skip;
        m_ramp_zero_seen = 0;
        m_run = 0;
        m_switching = 0;
        m_ov_armed = 0;
      end else if (!m_running(next)) begin
        m_run = 0;
        m_switching = 0;
        if (next == SEQ_OFF) m_ov_armed = 0;
      end else begin
        if (m_state == SEQ_SOFT_START && raw_valid && m_skip > 0) m_skip--;
        if (m_state == SEQ_SOFT_START && ref_status.vref == 0) m_ramp_zero_seen = 1;
        // duty of an update that entered after comp_run rose in this period
        if (m_run && duty_valid && duty_period == m_run_period) m_switching = 1;
        if (turn_on) begin
          m_run = 1;
          m_run_period = run_period + 1;
        end
        if (next != SEQ_SOFT_START || turn_on || target_ok) m_ov_armed = 1;
      end
      m_state = next;
    end
  end

  function automatic ref_cmd_e m_ref_cmd(seq_state_e state);
    case (state)
      SEQ_SOFT_START: return REF_SOFT_START;
      SEQ_ON: return REF_TRACK;
      SEQ_SOFT_STOP: return REF_SOFT_STOP;
      SEQ_FAULT: return REF_HOLD;
      default: return REF_ZERO;
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check(status.state == m_state, $sformatf(
            "state %s, model %s", status.state.name(), m_state.name()));
      check(ref_cmd == m_ref_cmd(m_state), $sformatf("ref_cmd %s", ref_cmd.name()));
      check(comp_run == m_run, $sformatf("comp_run %0b, model %0b", comp_run, m_run));
      check(switching == m_switching, $sformatf("switching %0b, model %0b", switching, m_switching
            ));
      check(ov_arm == m_ov_armed, $sformatf("ov_arm %0b, model %0b", ov_arm, m_ov_armed));
      check(uv_arm == (m_state == SEQ_ON), "uv_arm only in ON");
      check(pgood == (m_state == SEQ_ON && !fault), "pgood in ON without a latched fault");
      check(clear_req == (m_state == SEQ_FAULT && !(en && cfg.operation)),
            "clear request in FAULT while disabled");
      check(status.switching == switching && status.ov_armed == ov_arm && status.uv_armed == uv_arm,
            "status flags");
    end
  end

  // Helpers
  task automatic tick(int clocks = 1);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic wait_state(seq_state_e state, int limit, string what);
    int clocks;
    clocks = 0;
    while (status.state != state && clocks < limit) begin
      tick();
      clocks++;
    end
    check(status.state == state, $sformatf(
          "%s: state %s not reached in %0d clocks", what, state.name(), limit));
  endtask

  `define WAIT_FOR(cond, limit, what) \
    begin \
      int waited; \
      waited = 0; \
      while (!(cond) && waited < (limit)) begin \
        tick(); \
        waited++; \
      end \
      check(cond, $sformatf("%s not seen in %0d clocks", what, limit)); \
    end

  // Called in the first clock of SOFT_START. Walks the strobes one clock at a
  // time and checks that the compensator starts the clock after the first
  // fresh strobe that qualifies, and never earlier.
  int switch_on_code;
  int switch_on_strobe;

  task automatic expect_switch_on(int limit, string what, int skip = -1);
    int presented;
    int clocks;
    bit was_valid;
    int code;
    bit qualifies;
    presented = 0;
    clocks = 0;
    switch_on_strobe = -1;
    while (!comp_run && clocks < limit && status.state == SEQ_SOFT_START) begin
      was_valid = raw_valid;
      code = int'(raw_data);
      qualifies = 0;
      if (was_valid) begin
        presented++;
        qualifies = presented > ((skip < 0) ? int'(cfg.fresh_skip) : skip) &&
            (code >= 0 || (ov_arm && -code <= int'(ov_level)));
      end
      tick();
      clocks++;
      if (comp_run) begin
        check(qualifies, $sformatf("%s: switch-on after strobe %0d code %0d", what, presented, code
              ));
        switch_on_code   = code;
        switch_on_strobe = presented;
      end else if (qualifies && en && !fault) begin
        fail($sformatf("%s: no switch-on after fresh strobe %0d code %0d", what, presented, code));
      end
    end
    check(comp_run, $sformatf("%s: switch-on not seen", what));
  endtask

  // Waits for switching and checks it rose the clock after a duty strobe
  task automatic expect_switching(string what);
    int clocks;
    bit was_duty;
    clocks   = 0;
    was_duty = 0;
    while (!switching && clocks < 100) begin
      was_duty = duty_valid;
      tick();
      clocks++;
    end
    check(switching && was_duty && clocks <= 80, $sformatf(
          "%s: switching %0d clocks after switch-on", what, clocks));
  endtask

  // Tests
  task automatic test_prebias();
    vout = 100;
    forced = '{40, 30, 20};
    en = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    expect_switch_on(3000, "pre-bias");
    check(switch_on_strobe > 3 && switch_on_code >= 0, "stale samples ignored");
    check(!switching, "phases still tri-stated at switch-on");
    check(int'(ref_status.vref) >= vout - 2, "reference caught up with the pre-bias");
    expect_switching("pre-bias");
    wait_state(SEQ_ON, 2000, "soft start");
    tick(5);
    check(pgood && uv_arm && ov_arm, "ON flags");
  endtask

  task automatic test_above_target(int level_above);
    vout = target + level_above;
    en   = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    `WAIT_FOR(ref_status.at_target, 4000, "reference at target")
    check(!comp_run && !ov_arm, "no switch-on below the output");
    tick();
    check(ov_arm, "OV armed the clock after the reference reached target");
    if (level_above <= int'(ov_level)) begin
      expect_switch_on(40, "at target", 0);
      check(switch_on_code < 0, "switch-on with the output above target");
      expect_switching("at target");
      wait_state(SEQ_ON, 10, "ON");
    end else begin
      tick(400);
      check(!comp_run && status.state == SEQ_SOFT_START && ov_arm,
            "beyond the OV level no switch-on, OV left armed for protection");
      fault = 1'b1;
      tick();
      check(status.state == SEQ_FAULT && ov_arm, "FAULT, OV still armed");
      tick(5);
      check(!clear_req, "no clear request while enabled");
      en = 1'b0;
      tick();
      check(clear_req, "clear request once disabled");
      fault = 1'b0;
      tick();
      check(status.state == SEQ_OFF && !ov_arm, "OFF the clock after the fault falls");
    end
  endtask

  task automatic test_enable_drop();
    // before switch-on
    vout = 150;
    en   = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    tick(300);
    check(!comp_run, "pre-bias still above the reference");
    en = 1'b0;
    tick();
    check(status.state == SEQ_OFF && ref_cmd == REF_ZERO, "OFF before switch-on");
    tick(20);
    // after switch-on, before ON
    en = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    expect_switch_on(3000, "second start");
    tick(2);
    en = 1'b0;
    tick();
    check(status.state == SEQ_SOFT_STOP && comp_run, "SOFT_STOP after switch-on");
    wait_state(SEQ_OFF, 3000, "soft stop to OFF");
    check(!switching && !comp_run && !ov_arm, "OFF stops everything");
    // after ON
    tick(20);
    vout = 0;
    en   = 1'b1;
    wait_state(SEQ_ON, 4000, "ON");
    tick(100);
    en = 1'b0;
    tick();
    check(status.state == SEQ_SOFT_STOP && switching && ov_arm && !pgood,
          "SOFT_STOP keeps switching");
    while (status.state == SEQ_SOFT_STOP) begin
      check(switching, "switching through the ramp down");
      tick();
    end
    check(status.state == SEQ_OFF && int'(ref_status.vref) == 0, "OFF when vref reaches 0");
  endtask

  task automatic test_reenable();
    vout = 0;
    en   = 1'b1;
    wait_state(SEQ_ON, 4000, "ON");
    en = 1'b0;
    tick(200);
    check(status.state == SEQ_SOFT_STOP, "in SOFT_STOP");
    // output held where the ramp left it, stale samples read zero error
    forced = '{0, 0, 0};
    en = 1'b1;
    tick();
    check(status.state == SEQ_SOFT_START && !switching && !comp_run && !ov_arm,
          "re-enable restarts soft start tri-stated");
    expect_switch_on(3000, "re-enable");
    check(switch_on_strobe > 3, "stale samples ignored");
    check(int'(ref_status.vref) >= vout - 2, "reference back at the held output");
    wait_state(SEQ_ON, 4000, "ON again");

    // one clock of SOFT_STOP, so the reference status still shows the target
    en = 1'b0;
    tick();
    en = 1'b1;
    check(status.state == SEQ_SOFT_STOP && ref_status.at_target, "SOFT_STOP at target");
    tick();
    check(status.state == SEQ_SOFT_START, "back in SOFT_START");
    repeat (100) begin
      check(!ov_arm, "stale at-target status does not arm OV");
      tick();
    end
    wait_state(SEQ_ON, 4000, "ON a third time");
  endtask

  task automatic test_fault_states();
    seq_state_e states[4] = '{SEQ_OFF, SEQ_SOFT_START, SEQ_ON, SEQ_SOFT_STOP};
    foreach (states[i]) begin
      vout = 0;
      en   = states[i] != SEQ_OFF;
      wait_state(states[i] == SEQ_SOFT_STOP ? SEQ_ON : states[i], 4000, "reach state");
      if (states[i] == SEQ_SOFT_STOP) begin
        en = 1'b0;
        tick(10);
      end
      if (states[i] == SEQ_SOFT_START) tick(100);
      check(status.state == states[i], $sformatf("in %s", states[i].name()));
      fault = 1'b1;
      tick();
      check(status.state == SEQ_FAULT && ref_cmd == REF_HOLD && !switching && !comp_run && !pgood,
            $sformatf("FAULT the clock after the fault in %s", states[i].name()));
      tick(30);
      check(status.state == SEQ_FAULT && clear_req == !en, "clear request follows enable");
      check(ov_arm == (states[i] inside {SEQ_ON, SEQ_SOFT_STOP}) || states[i] == SEQ_SOFT_START,
            "OV arming held in FAULT");
      en = 1'b0;
      tick();
      check(clear_req, "clear requested with en low");
      tick(10);
      fault = 1'b0;
      tick();
      check(status.state == SEQ_OFF, "OFF the clock after the fault clears");
      tick(20);
    end
    // a fault cleared while still enabled restarts at once
    en = 1'b1;
    wait_state(SEQ_ON, 4000, "ON");
    fault = 1'b1;
    tick(20);
    fault = 1'b0;
    tick();
    check(status.state == SEQ_OFF, "OFF");
    tick();
    check(status.state == SEQ_SOFT_START, "restart from OFF");
    wait_state(SEQ_ON, 4000, "ON after restart");
  endtask

  task automatic test_operation_off();
    cfg.operation = 1'b0;
    en = 1'b1;
    tick(50);
    check(status.state == SEQ_OFF, "OPERATION off holds OFF");
    cfg.operation = 1'b1;
    wait_state(SEQ_ON, 4000, "ON");
    cfg.operation = 1'b0;
    tick();
    check(status.state == SEQ_SOFT_STOP, "OPERATION off starts soft stop");
    wait_state(SEQ_OFF, 4000, "OFF");
    cfg.operation = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "SOFT_START");
    fault = 1'b1;
    tick(3);
    check(!clear_req, "enabled, no clear request");
    cfg.operation = 1'b0;
    tick();
    check(clear_req, "OPERATION off requests the clear");
    fault = 1'b0;
    tick(3);
    check(status.state == SEQ_OFF, "OFF");
  endtask

  task automatic test_reset_mid();
    vout = 120;
    en   = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    tick(250);
    #2;
    rst_n = 1'b0;
    tick(2);
    check(status.state == SEQ_OFF && !comp_run && !switching && !ov_arm && !pgood,
          "reset mid soft start");
    forced = '{10, 10, 10};
    rst_n  = 1'b1;
    tick();
    check(status.state == SEQ_SOFT_START, "enabled through reset, SOFT_START next clock");
    expect_switch_on(3000, "after reset");
    check(switch_on_strobe > 3 && int'(ref_status.vref) >= vout - 2,
          "stale samples after reset ignored");
    wait_state(SEQ_ON, 4000, "ON");
  endtask

  int visits[seq_state_e];
  int switch_ons;
  bit m_run_seen;
  always @(negedge clk) begin
    if (rst_n) begin
      if (!visits.exists(status.state)) visits[status.state] = 0;
      visits[status.state]++;
      if (comp_run && !m_run_seen) switch_ons++;
      m_run_seen = comp_run;
    end
  end

  // Strobes of stopped updates that come within the compensator latency of
  // the switch-on must not start switching. The decimated stream never
  // places one there, so the test puts them in by hand.
  int duty_offsets[3] = '{5, CompLatency - 1, CompLatency};

  task automatic test_duty_latency();
    vout = 0;
    en   = 1'b1;
    wait_state(SEQ_SOFT_START, 4, "enable");
    duty_manual = 1'b1;
    duty_valid  = 1'b0;
    expect_switch_on(3000, "manual duty");
    foreach (duty_offsets[i]) begin
      tick(duty_offsets[i] - (i == 0 ? 0 : duty_offsets[i-1] + 1));
      duty_valid  = 1'b1;
      duty_period = (duty_offsets[i] >= CompLatency) ? run_period : 0;
      tick();
      duty_valid = 1'b0;
      check(switching == (duty_offsets[i] >= CompLatency), $sformatf(
            "duty strobe %0d clocks after comp_run rose", duty_offsets[i]));
    end
  endtask

  task automatic test_random();
    visits.delete();
    switch_ons = 0;
    for (int step = 0; step < 300; step++) begin
      unique case ($urandom_range(
          9
      ))
        0, 1, 2: en = ~en;
        3: fault = ~fault;
        4: cfg.operation = $urandom_range(3) != 0;
        5: vout = $urandom_range(0, target + 250);
        6: cfg.fresh_skip = 3'($urandom());
        7: forced = '{$urandom_range(40) - 20, $urandom_range(40) - 20};
        8: target = $urandom_range(60, 220);
        default: ;
      endcase
      if ($urandom_range(60) == 0) begin
        #2;
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
      end
      tick($urandom_range(1, 600));
    end
    $display(
        "random: %0d switch-ons, clocks per state OFF %0d SOFT_START %0d ON %0d SOFT_STOP %0d FAULT %0d",
        switch_ons, visits[SEQ_OFF], visits[SEQ_SOFT_START], visits[SEQ_ON], visits[SEQ_SOFT_STOP],
        visits[SEQ_FAULT]);
    check(switch_ons >= 10 && visits.num() == 5, "random run visited every state");
  endtask

  initial begin
    watchdog_clocks = WatchdogClocks;
    read_test_args("prebias", 7);
    void'($urandom(seed));

    cfg = CfgDefault.seq;
    ov_level = CfgDefault.prot.ov_level;
    target = 200;
    ramp_clocks = 4;
    vout = 0;
    foreach (vref_history[i]) vref_history[i] = 0;
    en = 1'b0;
    fault = 1'b0;
    adc_on = 1'b1;
    duty_manual = 1'b0;
    strobe_phase = 5;
    strobe_count = 0;
    raw_data = '0;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(30);

    case (test_name)
      "prebias": test_prebias();
      "above_target_inside": test_above_target(120);
      "above_target_beyond": test_above_target(200);
      "enable_drop": test_enable_drop();
      "reenable": test_reenable();
      "fault_states": test_fault_states();
      "operation_off": test_operation_off();
      "reset_mid": test_reset_mid();
      "duty_latency": test_duty_latency();
      default: begin
        if (test_name.substr(0, 5) == "random") test_random();
        else fail($sformatf("unknown test %s", test_name));
      end
    endcase
    tick(8);

    finish_test();
  end

endmodule
// verilator coverage_on
