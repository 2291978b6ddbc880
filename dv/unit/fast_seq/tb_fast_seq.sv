// Unit testbench of the fast-response sequencer
`timescale 1ps / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_fast_seq;
  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int unsigned HalfPeriod = 1302;
  localparam int Spacing = 16;
  localparam int DetectLimitClocks = 96;

  // Plant of the slow-ramp case
  localparam real ClockSeconds = 2.604e-9;
  localparam real AllOnSlew = 8.0 * (12.0 - 0.8) / 150.0e-9;
  localparam real Esr = 0.3e-3;
  localparam real Capacitance = 1.5e-3;
  localparam real AdcLsb = 0.625e-3;
  localparam real LinearSlew = 8.0 * (12.0 * 2047.0 / 8192.0 - 0.8) / 150.0e-9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  fast_cfg_t cfg;
  logic armed = 1'b1;
  phase_count_t populated = phase_count_t'(NumPhases);
  logic sample_valid = 1'b0;
  detect_sample_t sample = '0;
  fast_mode_e mode;
  logic hold;
  logic set_all;
  logic freeze;
  fast_status_t status;

  always #(HalfPeriod) clk = ~clk;

  bvr_fast_seq dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .armed_i       (armed),
      .populated_i   (populated),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .mode_o        (mode),
      .hold_o        (hold),
      .set_all_o     (set_all),
      .freeze_o      (freeze),
      .status_o      (status)
  );

  `include "bvr_tb_report.svh"

  fast_seq_model model;

  // Counts from the model's decisions
  int entries[fast_mode_e];
  int relock_entries = 0;
  int exits[exit_reason_e];
  longint compared_clocks = 0;

  // Lengths of the modes shown on mode_o, most recent last
  int step_lengths[$];
  int release_lengths[$];
  int shown_clocks = 0;
  fast_mode_e shown_mode = MODE_LINEAR;
  int lockout_lengths[$];
  int lockout_clocks_shown = 0;

  bit reset_at_edge = 1'b1;

  function automatic detect_flags_t flags_of(detect_sample_t value);
    /*verilator no_inline_task*/
    detect_flags_t flags;

    flags.step_event = value.step_event;
    flags.release_event = value.release_event;
    flags.relock = value.relock;
    flags.step_return = value.step_return;
    flags.release_return = value.release_return;
    flags.sum = int'(value.sum);
    flags.past = int'(value.past);
    flags.slope = int'(value.slope);
    return flags;
  endfunction

  always @(posedge clk) begin
    reset_at_edge = !rst_n;
    if (!rst_n) begin
      model.reset();
    end else begin
      model.cfg = cfg;
      model.populated = int'(populated);
      model.tick(armed, sample_valid, flags_of(sample));
      if (model.entered) entries[model.mode]++;
      if (model.relock_entry) relock_entries++;
      if (model.exit_reason != EXIT_NONE) exits[model.exit_reason]++;
    end
  end

  // Compare every clock out of reset; a reset asserted on a falling edge is judged from the next
  always @(negedge clk) begin
    if (reset_at_edge && !rst_n) begin
      check(mode == MODE_LINEAR && !hold && !set_all && !freeze && status == '0,
            "outputs not at their reset values during reset");
    end else if (!reset_at_edge && model != null) begin
      compared_clocks++;
      if (mode !== model.mode) fail($sformatf("mode_o %s, model %s", mode.name(), model.mode.name()));
      if (hold !== model.hold()) mismatch("hold_o", int'(hold), int'(model.hold()));
      if (set_all !== model.set_all()) mismatch("set_all_o", int'(set_all), int'(model.set_all()));
      if (freeze !== model.freeze()) mismatch("freeze_o", int'(freeze), int'(model.freeze()));
      if (status.mode !== model.mode) mismatch("status_o.mode", int'(status.mode), int'(model.mode));
      if (status.lockout !== model.lockout()) begin
        mismatch("status_o.lockout", int'(status.lockout), int'(model.lockout()));
      end
      if (int'(status.step_count) != model.step_count) begin
        mismatch("status_o.step_count", int'(status.step_count), model.step_count);
      end
      if (int'(status.release_count) != model.release_count) begin
        mismatch("status_o.release_count", int'(status.release_count), model.release_count);
      end
    end

    // Mode and lockout lengths as the design shows them
    if (rst_n && status.lockout) begin
      lockout_clocks_shown++;
    end else if (lockout_clocks_shown > 0) begin
      lockout_lengths.push_back(lockout_clocks_shown);
      lockout_clocks_shown = 0;
    end
    if (rst_n && mode == shown_mode) begin
      shown_clocks++;
    end else begin
      if (shown_mode == MODE_STEP) step_lengths.push_back(shown_clocks);
      if (shown_mode == MODE_RELEASE) release_lengths.push_back(shown_clocks);
      shown_mode = rst_n ? mode : MODE_LINEAR;
      shown_clocks = 1;
    end
  end

  // Stimulus from a falling edge
  task automatic tick(int clocks = 1);
    repeat (clocks) begin
      @(negedge clk);
      sample_valid = 1'b0;
    end
  endtask

  function automatic detect_sample_t make_sample(bit step = 0, bit release_event = 0,
                                                 bit relock = 0, bit step_return = 0,
                                                 bit release_return = 0, int sum = 0,
                                                 int past = 0, int slope = 0);
    /*verilator no_inline_task*/
    detect_sample_t value;

    value.step_event = step;
    value.release_event = release_event;
    value.relock = relock;
    value.step_return = step_return;
    value.release_return = release_return;
    value.sum = $bits(value.sum)'(sum);
    value.past = $bits(value.past)'(past);
    value.slope = $bits(value.slope)'(slope);
    return value;
  endfunction

  // One sample, then the rest of its 16 clocks (or gap)
  task automatic send(detect_sample_t value, int gap = Spacing);
    sample_valid = 1'b1;
    sample = value;
    tick();
    tick(gap - 1);
  endtask

  // A sample that is no event and no return, so a STEP or RELEASE runs on
  task automatic send_quiet(int count = 1, int sum = 0);
    repeat (count) send(make_sample(.sum(sum)));
  endtask

  task automatic apply_reset(int clocks = 2);
    rst_n = 1'b0;
    tick(clocks);
    rst_n = 1'b1;
  endtask

  function automatic fast_cfg_t plain_cfg();
    /*verilator no_inline_task*/
    fast_cfg_t value;

    value = CfgDefault.fast;
    value.step_gain = 8'd64;
    value.slope_gain = 8'd0;
    return value;
  endfunction

  function automatic int last_step();
    return step_lengths.size() == 0 ? -1 : step_lengths[$];
  endfunction

  function automatic int last_lockout();
    return lockout_lengths.size() == 0 ? -1 : lockout_lengths[$];
  endfunction

  function automatic int last_release();
    return release_lengths.size() == 0 ? -1 : release_lengths[$];
  endfunction

  // Tests
  task automatic test_step_sizing();
    cfg = plain_cfg();

    // Entry sized from sum - past = 30, no update
    send(make_sample(.step(1), .sum(40), .past(10)));
    send_quiet(4, 40);
    check(last_step() == 30, $sformatf("STEP of size 30 lasted %0d", last_step()));
    check(exits[EXIT_SIZE] == 1, "exit by size");
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // Updated by each sample during STEP: 30, then 45, then 60
    send(make_sample(.step(1), .sum(40), .past(10)));
    send(make_sample(.sum(55), .past(-99)));
    send(make_sample(.sum(70), .past(-99)));
    send_quiet(4, 70);
    check(last_step() == 60, $sformatf("updated STEP lasted %0d, expected 60", last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // An update below the elapsed time ends the STEP as soon as it lands
    send(make_sample(.step(1), .sum(90), .past(10)));
    send(make_sample(.sum(20), .past(10)));
    send_quiet(4);
    check(last_step() == 16 + 4, $sformatf("STEP shortened by an update lasted %0d", last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // Slope term and the default gains: (21 x 24 + 14 x 40 + 32) >>> 6 = 17. The
    // entering sample cannot end the STEP, the second sample's length lands at t = 19.
    cfg = CfgDefault.fast;
    send(make_sample(.step(1), .sum(30), .past(6), .slope(40)), 1);
    check(model.last_size == 17, $sformatf("default gains sized %0d, expected 17", model.last_size));
    tick(Spacing - 1);
    send_quiet(3, 30);
    check(last_step() == 20, $sformatf("default gains gave %0d clocks, expected 20", last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // Gains and bounds written in the clock after the decision do not count
    cfg.step_min_clocks = 8'd20;
    send(make_sample(.step(1), .sum(30), .past(6), .slope(40)), 1);
    cfg.step_gain = 8'd255;
    cfg.slope_gain = 8'd255;
    cfg.step_min_clocks = 8'd60;
    tick(Spacing - 1);
    check(last_step() == 20, $sformatf("settings of the decision clock gave %0d clocks", last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);
    cfg = CfgDefault.fast;

    // Deficit at or below zero gives the minimum
    send(make_sample(.step(1), .sum(10), .past(20), .slope(-50)));
    send_quiet(3);
    check(last_step() == int'(cfg.step_min_clocks), $sformatf(
          "surplus gave %0d clocks, expected the minimum", last_step()));
  endtask

  // One STEP whose two samples see the populated counts given, with a third
  // count between them that no decision clock reads
  task automatic populated_step(input int entry_count, input int between_count,
                                input int second_count, input int past, input int slope,
                                input int size, input int clocks);
    populated = phase_count_t'(entry_count);
    send(make_sample(.step(1), .sum(30), .past(past), .slope(slope)), 1);
    check(model.last_size == size, $sformatf("N = %0d sized %0d, expected %0d", entry_count,
                                             model.last_size, size));
    populated = phase_count_t'(between_count);
    tick(Spacing - 1);
    populated = phase_count_t'(second_count);
    send_quiet(3, 30);
    check(last_step() == clocks, $sformatf("N = %0d at the second sample gave %0d clocks, expected %0d",
                                           second_count, last_step(), clocks));
    send(make_sample(.step_return(1)));
    send_quiet(14);
  endtask

  // Gains scaled by 8/N of the populated count, read in the decision clock
  task automatic test_step_populated();
    cfg = CfgDefault.fast;

    // N = 4: Gs 42, Gg 28, (42 x 24 + 28 x 40 + 32) >>> 6 = 33 from both samples
    populated_step(4, 8, 4, 6, 40, 33, 33);

    // N = 2 at entry, 8 at the second sample: (21 x 24 + 14 x 40 + 32) >>> 6 = 17, so
    // the STEP ends when the second length lands at t = 19
    populated_step(2, 2, 8, 6, 40, 67, 20);

    // N = 0 acts as 1 and N = 11 as 8: 5632 >>> 6 = 88 for jump 20 and g_ref 20,
    // then 11 at N = 11, which ends the STEP as soon as it lands
    populated_step(0, 0, 11, 10, 20, 88, 20);
    populated = phase_count_t'(NumPhases);
  endtask

  task automatic test_step_times();
    cfg = plain_cfg();
    // STEPs back to back, which a RELEASE lockout would refuse
    cfg.lockout_clocks = 10'd0;

    // Minimum, and the floor of four clocks for a smaller length
    cfg.step_min_clocks = 8'd12;
    send(make_sample(.step(1), .sum(1), .past(0)));
    send_quiet(2);
    check(last_step() == 12, $sformatf("minimum of 12 gave %0d", last_step()));
    send(make_sample(.step_return(1)));
    cfg.step_min_clocks = 8'd1;
    send(make_sample(.step(1), .sum(0), .past(0)));
    send_quiet(2);
    check(last_step() == 4, $sformatf("length 1 lasted %0d, expected 4", last_step()));
    send(make_sample(.step_return(1)));

    // Maximum: clamps the size, and ends a STEP before its length lands
    cfg.step_min_clocks = 8'd8;
    cfg.step_max_clocks = 8'd40;
    send(make_sample(.step(1), .sum(300), .past(0)));
    send_quiet(4, 300);
    check(last_step() == 40, $sformatf("maximum of 40 gave %0d", last_step()));
    send(make_sample(.step_return(1)));
    cfg.step_max_clocks = 8'd2;
    send(make_sample(.step(1), .sum(300), .past(0)));
    send_quiet(2);
    check(last_step() == 2 && exits[EXIT_MAX] == 1, $sformatf("maximum of 2 gave %0d", last_step()));
    send(make_sample(.step_return(1)));
    cfg.step_max_clocks = 8'd0;
    send(make_sample(.step(1), .sum(300), .past(0)));
    send_quiet(2);
    check(last_step() == 1, $sformatf("maximum of 0 gave %0d", last_step()));
    send(make_sample(.step_return(1)));

    // An entering size above the minimum cannot end the STEP on its own
    cfg.step_max_clocks = 8'd70;
    send(make_sample(.step(1), .sum(30), .past(0)), 1);
    tick(80);
    check(last_step() == 70, $sformatf("entering size 30 alone gave %0d, expected the maximum",
                                       last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(12);

    // Maximum lowered during STEP, below the landed length
    cfg.step_max_clocks = 8'd96;
    send(make_sample(.step(1), .sum(80), .past(0)), 1);
    tick(20);
    cfg.step_max_clocks = 8'd30;
    tick(15);
    send_quiet(3);
    check(last_step() == 30, $sformatf("maximum lowered to 30 gave %0d", last_step()));
    check(exits[EXIT_MAX] == 4, "four exits by the maximum");
    cfg = plain_cfg();
    send(make_sample(.step_return(1)));
    send_quiet(12);

    // RELEASE maximum
    cfg.release_max_clocks = 10'd50;
    send(make_sample(.release_event(1), .step_return(1)));
    send_quiet(5);
    check(last_release() == 50, $sformatf("RELEASE maximum of 50 gave %0d", last_release()));
    cfg.release_max_clocks = 10'd1023;
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.release_event(1), .step_return(1)));
    send_quiet(70);
    check(last_release() == 1023, $sformatf("RELEASE maximum of 1023 gave %0d", last_release()));
  endtask

  task automatic test_step_exits();
    cfg = plain_cfg();
    // STEPs back to back, which a RELEASE lockout would refuse
    cfg.lockout_clocks = 10'd0;

    // Derivative return, sized time and maximum, one each
    send(make_sample(.step(1), .sum(200), .past(0)));
    send(make_sample(.step_return(1)));
    check(last_step() == 16 && exits[EXIT_RETURN] == 1, $sformatf(
          "exit on the return after %0d clocks", last_step()));
    send_quiet(14);
    send(make_sample(.step(1), .sum(25), .past(0)));
    send_quiet(3, 25);
    check(last_step() == 25 && exits[EXIT_SIZE] == 1, "exit at the sized time");
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // The maximum ends a STEP only before its length lands or after it is lowered
    cfg.step_max_clocks = 8'd3;
    send(make_sample(.step(1), .sum(200), .past(0)));
    check(last_step() == 3 && exits[EXIT_MAX] == 1, "exit at the maximum");
    send(make_sample(.step_return(1)));
    cfg.step_max_clocks = 8'd20;
    send(make_sample(.step(1), .sum(200), .past(0)));
    send_quiet(3, 200);
    check(last_step() == 20 && exits[EXIT_SIZE] == 2, "a size clamped to the maximum exits as sized");
  endtask

  // No second STEP until a sample has returned below step_exit_level
  task automatic test_step_reentry();
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd0;

    send(make_sample(.step(1), .sum(20), .past(0)));
    send_quiet(2);
    send(make_sample(.step(1), .sum(20), .past(0)));
    check(entries[MODE_STEP] == 1, "second step blocked before a return");
    send(make_sample(.relock(1), .sum(20), .past(0)));
    check(entries[MODE_STEP] == 1, "relock blocked before a return");
    send(make_sample(.step_return(1)));
    send(make_sample(.step(1), .sum(20), .past(0)));
    check(entries[MODE_STEP] == 2, "step accepted after a return");
    check(model.step_count == 3, "blocked steps still counted");

    // A return on a blocked step clears the block, a return in an entry clock does not
    send_quiet(3);
    send(make_sample(.step(1), .step_return(1), .sum(20), .past(0)));
    check(entries[MODE_STEP] == 2 && !model.reentry_block, "blocked step with a return");
    send(make_sample(.step(1), .step_return(1), .sum(20), .past(0)));
    check(entries[MODE_STEP] == 3 && model.reentry_block, "entry with a return keeps the block");
  endtask

  task automatic test_release();
    cfg = plain_cfg();

    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_RELEASE && hold && !set_all && freeze, "RELEASE outputs");
    send(make_sample(.step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    check(last_release() == 32 && exits[EXIT_RETURN] == 1, $sformatf(
          "RELEASE ended on its return after %0d", last_release()));
    check(status.lockout && freeze && !hold, "STEP lockout after RELEASE");

    // A release during STEP or RELEASE is ignored
    send_quiet(14);
    send(make_sample(.step(1), .sum(200), .past(0)));
    send(make_sample(.release_event(1), .sum(200)));
    check(mode == MODE_STEP, "release ignored in STEP");
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.step_return(1)));
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_RELEASE && entries[MODE_RELEASE] == 2, "release ignored in RELEASE");
    check(model.release_count == 4, "every release counted");
  endtask

  task automatic test_lockout();
    int lockouts;

    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd100;

    // RELEASE lockout after STEP: a release and a confirmed step are ignored, a relock is not
    send(make_sample(.step(1), .sum(10), .past(0)));
    send_quiet(1);
    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_LINEAR && status.lockout, "release ignored in the RELEASE lockout");
    send(make_sample(.step(1), .sum(10), .past(0)));
    check(mode == MODE_LINEAR && status.lockout && entries[MODE_STEP] == 1,
          "confirmed step ignored in the RELEASE lockout");
    send(make_sample(.relock(1), .sum(10), .past(0)));
    check(entries[MODE_STEP] == 2, "relock accepted in the RELEASE lockout");

    // Lockout in clocks c + 1 to c + 100 after an exit in clock c
    send_quiet(8);
    check(last_lockout() == 100, $sformatf("RELEASE lockout lasted %0d", last_lockout()));
    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_RELEASE, "release accepted after the lockout");

    // STEP lockout after RELEASE: a step is ignored, a release is not
    send(make_sample(.release_return(1), .step_return(1)));
    send(make_sample(.step(1), .sum(10), .past(0)));
    check(mode == MODE_LINEAR && status.lockout, "step ignored in the STEP lockout");
    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_RELEASE, "release accepted in the STEP lockout");
    send(make_sample(.release_return(1), .step_return(1)));
    send_quiet(8);
    check(last_lockout() == 100, $sformatf("STEP lockout lasted %0d", last_lockout()));
    send(make_sample(.step(1), .sum(10), .past(0)));
    check(entries[MODE_STEP] == 3, "step accepted after the STEP lockout");

    // Lockout of 0 and of 1023
    send_quiet(8);
    lockouts = lockout_lengths.size();
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    check(!status.lockout && !freeze, "no lockout at 0");
    check(lockout_lengths.size() == lockouts, "lockout of 0 shows nothing");
    cfg.lockout_clocks = 10'd1023;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    send_quiet(70);
    check(last_lockout() == 1023, $sformatf("lockout of 1023 lasted %0d", last_lockout()));
  endtask

  // Relock during RELEASE and during the STEP lockout that follows it
  task automatic test_relock();
    cfg = plain_cfg();

    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.step_return(1)));
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_STEP && relock_entries == 1, "relock from RELEASE");
    check(hold, "hold stays high through the relock");
    check(model.step_count == 0, "relock not counted");
    send(make_sample(.step_return(1)));

    // After the RELEASE lockout of that STEP, into RELEASE and out, then a relock in the STEP lockout
    send_quiet(12);
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    check(status.lockout, "STEP lockout");
    send(make_sample(.step(1), .relock(0), .sum(40), .past(0)));
    check(mode == MODE_LINEAR, "confirmed step ignored in the STEP lockout");
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_STEP && relock_entries == 2 && !status.lockout,
          "relock starts STEP in the STEP lockout");

    // A relock sample in LINEAR without a lockout does nothing
    send(make_sample(.step_return(1)));
    send_quiet(12);
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_LINEAR, "relock without a STEP lockout");

    // The re-entry block also holds back a relock from RELEASE
    send(make_sample(.step(1), .sum(20), .past(0)));
    send_quiet(1);
    send_quiet(12);
    send(make_sample(.release_event(1), .sum(20)));
    check(mode == MODE_RELEASE, "release with the block still set");
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_RELEASE, "relock blocked during RELEASE");
  endtask

  // A STEP lockout of 32 clocks from a RELEASE that ends on its return in
  // clock c. The next samples act in c + 16, c + 32 (the last clock of the
  // lockout) and c + 48.
  task automatic release_then_lockout();
    cfg.lockout_clocks = 10'd32;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    check(status.lockout, "STEP lockout after RELEASE");
  endtask

  // End a STEP and wait out its RELEASE lockout
  task automatic end_step();
    send(make_sample(.step_return(1)));
    send_quiet(12);
  endtask

  // A step confirmed in the STEP lockout whose run outlasts it
  task automatic test_deferred_step();
    int events;

    cfg = plain_cfg();

    // Confirmed in the last clock of the lockout, started by the next sample
    release_then_lockout();
    send(make_sample(.sum(16), .past(0)));
    send(make_sample(.step(1), .sum(21), .past(0)), 1);
    check(mode == MODE_LINEAR, "step in the last lockout clock");
    tick(Spacing - 1);
    check(!status.lockout && last_lockout() == 32, $sformatf("lockout lasted %0d", last_lockout()));
    send(make_sample(.relock(1), .sum(36), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 1, "deferred step did not start STEP");
    check(model.step_count == 1, "deferred entry counted as a step");
    tick(Spacing - 1);
    end_step();

    // Any sample at or above step_exit_level starts it, not only a relock sample
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR, "deferred step started inside the lockout");
    send(make_sample(.sum(9), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "deferred step at d = 9");
    tick(Spacing - 1);
    end_step();

    // A return after the lockout clears it, and a relock sample then does nothing
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    send(make_sample(.step_return(1), .sum(3), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    send(make_sample(.relock(1), .sum(30), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2, "deferred step survived a return");

    // A return inside the lockout clears it too
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)), 8);
    send(make_sample(.step_return(1)), 8);
    send(make_sample(.sum(18), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2,
          "deferred step survived a return in the lockout");

    // An event with a return sets nothing
    release_then_lockout();
    send(make_sample(.step(1), .step_return(1), .sum(18), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2, "event with a return deferred a step");

    // A RELEASE entry clears it
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)));
    send(make_sample(.release_event(1), .sum(-30), .past(0)));
    check(mode == MODE_RELEASE, "release in the STEP lockout");
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.release_return(1), .sum(10), .past(0)));
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2, "deferred step survived a RELEASE");

    // Disarming clears it with the lockout
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)), 4);
    armed = 1'b0;
    tick();
    armed = 1'b1;
    tick(Spacing - 5);
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2, "deferred step survived a disarm");

    // So does a disable, and a later event is an ordinary entry
    release_then_lockout();
    send(make_sample(.step(1), .sum(18), .past(0)), 4);
    cfg.enable = 1'b0;
    tick();
    cfg.enable = 1'b1;
    tick(Spacing - 5);
    send(make_sample(.sum(18), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 2, "deferred step survived a disable");
    events = model.step_count;
    send(make_sample(.step(1), .sum(18), .past(0)));
    check(mode == MODE_STEP && model.step_count == events + 1, "step after a cleared deferral");
    end_step();

    // The entry that it starts captures the reference of its own sample and is sized like any
    // other, so 30 at entry and 60 - 10 = 50 from the next sample
    release_then_lockout();
    send(make_sample(.step(1), .sum(20), .past(0)));
    send(make_sample(.sum(23), .past(0)));
    send(make_sample(.sum(40), .past(10)), 1);
    check(mode == MODE_STEP && model.last_size == 30, $sformatf(
          "deferred entry sized %0d, expected 30", model.last_size));
    tick(Spacing - 1);
    send(make_sample(.sum(60), .past(-99)));
    send_quiet(3, 60);
    check(last_step() == 50, $sformatf("deferred STEP lasted %0d, expected 50", last_step()));
    check(entries[MODE_STEP] == 4, $sformatf("%0d STEP entries, expected 4", entries[MODE_STEP]));
  endtask

  // Relock samples in both lockouts and after them
  task automatic test_relock_in_lockouts();
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd100;

    // RELEASE lockout after a minimum STEP, with the re-entry block cleared by a return
    send(make_sample(.step(1), .sum(5), .past(0)));
    check(mode == MODE_LINEAR && status.lockout, "RELEASE lockout after STEP");
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_LINEAR, "relock with the re-entry block set");
    send(make_sample(.step_return(1)));
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_STEP && entries[MODE_STEP] == 2 && !status.lockout,
          "relock in the RELEASE lockout");
    check(model.step_count == 1, "relock entry counted");
    send(make_sample(.step_return(1)));
    send_quiet(8);

    // After the lockout a relock sample alone does nothing
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_LINEAR && !status.lockout && entries[MODE_STEP] == 2,
          "relock with no lockout");

    // In the STEP lockout as before, from its first clock
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)), 1);
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_STEP && entries[MODE_STEP] == 3,
          "relock in the first clock of the STEP lockout");
  endtask

  // A 40 A rise in the recovery of a release, with the samples that the
  // detector gives at the defaults. The rise starts in clock t0, with
  // lockout_left clocks of the STEP lockout left, its first sample acts in
  // t0 + first_offset, and the pins go high one clock after mode_o.
  task automatic recovery_rise(input int lockout_left, input int first_offset, input int d_values[],
                               input string what);
    int started;
    int offset;

    cfg = CfgDefault.fast;
    cfg.lockout_clocks = 10'(Spacing + lockout_left - 1 - first_offset);
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    started = -1;
    offset = first_offset;
    foreach (d_values[i]) begin
      int d;
      bit run_event;

      d = d_values[i];
      run_event = i > 0 && d >= 16 && d_values[i-1] >= 16 && (i < 2 || d_values[i-2] < 16);
      sample_valid = 1'b1;
      sample = make_sample(.step(run_event), .relock(d >= 24), .step_return(d < 6), .sum(d),
                           .past(0), .slope(-60));
      for (int k = 0; k < Spacing; k++) begin
        tick();
        if (started < 0 && mode == MODE_STEP) started = offset + k + 1;
      end
      offset += Spacing;
    end
    $display("%s: all phases high %0d clocks after the start of the rise", what, started + 1);
    check(started >= 0 && started + 1 <= DetectLimitClocks, $sformatf(
          "%s: all phases high after %0d clocks", what, started + 1));
    send(make_sample(.step_return(1)));
    send_quiet(14);
  endtask

  // A rise confirmed in the RELEASE lockout of a STEP, whose run goes on past the lockout but
  // never reaches relock_step_level. The confirmation is dropped and no deferred step is set, so
  // the specification gives this rise no STEP at all.
  task automatic test_rise_in_release_lockout();
    int d_values[5] = '{10, 18, 22, 22, 20};
    int steps_before;

    cfg = CfgDefault.fast;
    cfg.lockout_clocks = 10'(3 * Spacing + 8);
    send(make_sample(.step(1), .sum(40), .past(0)));
    send(make_sample(.step_return(1)));
    check(mode == MODE_LINEAR && status.lockout, "RELEASE lockout after STEP");
    steps_before = entries[MODE_STEP];

    foreach (d_values[i]) begin
      int d;
      bit run_event;

      d = d_values[i];
      run_event = i > 0 && d >= 16 && d_values[i-1] >= 16 && (i < 2 || d_values[i-2] < 16);
      if (run_event) check(status.lockout, "confirmation outside the RELEASE lockout");
      if (i == 3) check(!status.lockout, "RELEASE lockout still active after the confirmation");
      send(make_sample(.step(run_event), .relock(d >= 24), .step_return(d < 6), .sum(d), .past(0),
                       .slope(-60)));
      check(mode == MODE_LINEAR && entries[MODE_STEP] == steps_before, $sformatf(
            "STEP started at d = %0d after a confirmation in the RELEASE lockout", d));
    end
    send_quiet(4, 20);
    check(entries[MODE_STEP] == steps_before, "the dropped confirmation started STEP later");
  endtask

  // A deferred step waits for a sample after the lockout, and that sample is the entering one, so
  // the later size is 60 - 10 + 5 = 55 against its past and slope
  task automatic test_deferred_entry();
    cfg = plain_cfg();
    cfg.slope_gain = 8'd64;

    release_then_lockout();
    send(make_sample(.sum(16), .past(0), .slope(-40)));
    send(make_sample(.step(1), .sum(21), .past(0), .slope(-40)), 1);
    for (int k = 1; k < Spacing; k++) begin
      tick();
      check(mode == MODE_LINEAR, $sformatf("STEP %0d clocks after the lockout, with no sample", k));
    end
    send(make_sample(.sum(30), .past(10), .slope(5)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 1, "deferred step did not start STEP");
    tick(Spacing - 1);
    send(make_sample(.sum(60), .past(-99), .slope(-99)));
    send_quiet(3, 60);
    check(last_step() == 55, $sformatf("deferred STEP lasted %0d, expected 55", last_step()));
    check(model.step_count == 1, "deferred entry counted again");
  endtask

  // A step event on the sample that ends a RELEASE, as at confirm 0
  task automatic test_deferred_after_release();
    cfg = plain_cfg();

    // Held through the STEP lockout, started by the first sample after it
    cfg.lockout_clocks = 10'd32;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.step(1), .release_return(1), .sum(17), .past(0)), 1);
    check(mode == MODE_LINEAR && status.lockout, "step event did not end the RELEASE");
    tick(Spacing - 1);
    send(make_sample(.sum(21), .past(0)));
    send(make_sample(.sum(22), .past(0)), 1);
    check(mode == MODE_LINEAR, "deferred step started inside the lockout");
    tick(Spacing - 1);
    send(make_sample(.sum(22), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 1, "step event at the end of a RELEASE lost");
    check(model.step_count == 1, $sformatf("%0d steps counted, expected 1", model.step_count));
    tick(Spacing - 1);
    end_step();

    // With no lockout, the next sample starts it
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.step(1), .release_return(1), .sum(17), .past(0)));
    send(make_sample(.sum(21), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "deferred step without a lockout");
    tick(Spacing - 1);
    end_step();

    // A relock sample in the lockout comes first
    cfg.lockout_clocks = 10'd192;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.step(1), .release_return(1), .sum(17), .past(0)));
    send(make_sample(.relock(1), .sum(26), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 3, "relock after the deferral");
    tick(Spacing - 1);
    end_step();

    // A step event with a return sets nothing
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.step(1), .step_return(1), .release_return(1), .sum(5), .past(0)));
    send(make_sample(.sum(21), .past(0)));
    check(mode == MODE_LINEAR && entries[MODE_STEP] == 3, "step event with a return deferred");
    check(model.step_count == 4, $sformatf("%0d steps counted, expected 4", model.step_count));
  endtask

  // With relock_step_level below step_exit_level a sample can be both a relock
  // sample and a return, and such a sample starts no STEP
  task automatic test_relock_on_return();
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd100;

    // RELEASE lockout of a minimum STEP, with the re-entry block cleared
    send(make_sample(.step(1), .sum(5), .past(0)));
    check(mode == MODE_LINEAR && status.lockout, "RELEASE lockout after STEP");
    send(make_sample(.step_return(1), .sum(2), .past(0)));
    repeat (3) begin
      send(make_sample(.relock(1), .step_return(1), .sum(5), .past(0)));
      check(mode == MODE_LINEAR && entries[MODE_STEP] == 1, "relock with a return started STEP");
    end
    send(make_sample(.relock(1), .sum(7), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "relock in the RELEASE lockout");
    tick(Spacing - 1);
    end_step();

    // STEP lockout
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)));
    send(make_sample(.relock(1), .step_return(1), .sum(5), .past(0)));
    check(mode == MODE_LINEAR && status.lockout, "relock with a return in the STEP lockout");
    send_quiet(8);

    // RELEASE goes on past a relock sample with a return
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.relock(1), .step_return(1), .sum(5), .past(0)));
    check(mode == MODE_RELEASE, "relock with a return ended RELEASE");
    send(make_sample(.relock(1), .sum(7), .past(0)), 1);
    check(mode == MODE_STEP && entries[MODE_STEP] == 3, "relock from RELEASE");
    check(relock_entries == 2, $sformatf("%0d relock entries, expected 2", relock_entries));
  endtask

  task automatic test_release_recovery();
    int recovery_d[6] = '{-22, -25, -9, 11, 37, 45};

    // The reported case, with d = 16 at t0 + 10, 21 (confirmed) in the last
    // clock of the lockout at t0 + 26, then relock samples after it
    recovery_rise(27, 10, '{16, 21, 36, 52, 55, 53, 40, 20}, "confirmed in the last lockout clock");
    check(entries[MODE_STEP] == 1, "one STEP for the rise");

    // A rise from d = -22 in the RELEASE lockout of a STEP, with the re-entry
    // block cleared, relocks at d = 37 before its run can confirm
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd192;
    send(make_sample(.step(1), .sum(5), .past(0)));
    send(make_sample(.step_return(1), .sum(4), .past(0)));
    foreach (recovery_d[i]) begin
      int d;

      d = recovery_d[i];
      send(make_sample(.relock(d >= 24), .step_return(d < 6), .step(i == 5), .sum(d), .past(0)), 1);
      if (i < 4) check(mode == MODE_LINEAR && status.lockout, "rise before its relock sample");
      if (i == 4) check(mode == MODE_STEP, "relock in the RELEASE lockout did not start STEP");
      tick(Spacing - 1);
    end
  endtask

  // Run-time disable: counts go on, mode stays LINEAR
  task automatic test_disable();
    cfg = plain_cfg();
    cfg.enable = 1'b0;
    send(make_sample(.step(1), .sum(40), .past(0)));
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.relock(1), .sum(40), .past(0)));
    check(mode == MODE_LINEAR && !freeze, "disabled");
    check(status.step_count == 1 && status.release_count == 1, "counts while disabled");

    // Disable in mid-STEP clears the mode, the lockout and the block
    cfg.enable = 1'b1;
    send(make_sample(.step(1), .sum(80), .past(0)));
    tick(5);
    cfg.enable = 1'b0;
    tick();
    cfg.enable = 1'b1;
    check(mode == MODE_LINEAR && !status.lockout, "disabled in mid-STEP");
    tick(Spacing - 7);
    send(make_sample(.step(1), .sum(80), .past(0)));
    check(mode == MODE_STEP, "no block left after the disable");
  endtask

  // Disarm by a fault or by leaving ON, in mid-STEP and in mid-RELEASE
  task automatic test_disarm();
    cfg = plain_cfg();

    send(make_sample(.step(1), .sum(80), .past(0)), 6);
    armed = 1'b0;
    tick();
    check(mode == MODE_LINEAR && !hold && !set_all, "disarmed in mid-STEP");
    tick(3);
    armed = 1'b1;
    tick(6);
    send(make_sample(.step(1), .sum(80), .past(0)));
    check(mode == MODE_STEP, "STEP again after rearming");
    send(make_sample(.step_return(1)));
    send_quiet(13);

    send(make_sample(.release_event(1), .step_return(1)), 40);
    armed = 1'b0;
    tick();
    check(mode == MODE_LINEAR && !hold && !status.lockout && !freeze, "disarmed in mid-RELEASE");

    // Samples while disarmed are ignored but counted
    send(make_sample(.step(1), .sum(80), .past(0)));
    check(mode == MODE_LINEAR && status.step_count == 3, "disarmed sample");
    armed = 1'b1;
    send(make_sample(.release_event(1), .step_return(1)));
    check(mode == MODE_RELEASE, "no lockout left after the disarm");
  endtask

  // Reset in mid-STEP, then a sample in the first clock after reset
  task automatic test_reset();
    cfg = plain_cfg();

    send(make_sample(.step(1), .sum(80), .past(0)), 5);
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    tick(2);
    check(mode == MODE_LINEAR && status == '0, "reset clears the mode and the counts");
    rst_n = 1'b1;
    send(make_sample(.step(1), .sum(30), .past(0)));
    check(mode == MODE_STEP && status.step_count == 1, "sample in the first clock after reset");
    send_quiet(2, 30);
    check(last_step() == 30, $sformatf("sized STEP after reset lasted %0d", last_step()));

    // Reset in mid-RELEASE and during a lockout
    send(make_sample(.release_event(1), .step_return(1)), 9);
    apply_reset(1);
    check(mode == MODE_LINEAR && !status.lockout, "reset in mid-RELEASE");
    send(make_sample(.release_event(1), .step_return(1)));
    send(make_sample(.release_return(1), .step_return(1)), 3);
    apply_reset(3);
    check(!status.lockout && !freeze, "reset in a lockout");
    send(make_sample(.step(1), .sum(30), .past(0)));
    check(mode == MODE_STEP, "no lockout after reset");
  endtask

  // A 120 A load ramp at 400 A/us into a plant, through the detector model at
  // the defaults, closed through the design's mode. Outside fast mode the
  // linear loop is taken as pinned at u_max while the output is low, and the
  // ADC delivers each conversion one sample period after taking it.
  task automatic ramp_run(input real base, input real amount, input bit enable,
                          output real undershoot, output int step_entries, output int step_clocks,
                          output real peak);
    detector_model detector;
    real load;
    real inductor;
    real capacitor;
    real error;
    int converted;
    fast_mode_e last_mode;

    cfg = CfgDefault.fast;
    cfg.enable = enable;
    detector = new();
    detector.cfg.predict_en = 1'b0;
    load = base;
    inductor = base;
    capacitor = 0.0;
    converted = 0;
    undershoot = 0.0;
    step_entries = 0;
    step_clocks = 0;
    peak = 0.0;
    last_mode = MODE_LINEAR;

    for (longint clock = 0; clock < 2000; clock++) begin
      bit strobe;
      detect_result_t result;

      // Load ramp from clock 200, inductors slew all-on while STEP is shown
      if (clock >= 200) load = base + (amount < (clock - 200) * ClockSeconds * 400.0e6 ?
          amount : (clock - 200) * ClockSeconds * 400.0e6);
      if (mode == MODE_STEP) inductor += AllOnSlew * ClockSeconds;
      if (mode == MODE_RELEASE) inductor -= 8.0 * 0.8 / 150.0e-9 * ClockSeconds;
      if (mode == MODE_LINEAR && error > 0.0 && inductor < load) inductor += LinearSlew * ClockSeconds;
      if (inductor > peak) peak = inductor;
      capacitor += (inductor - load) * ClockSeconds / Capacitance;
      error = -(capacitor + (inductor - load) * Esr) / AdcLsb;
      if (error * AdcLsb * 1e3 > undershoot) undershoot = error * AdcLsb * 1e3;

      // Detector model, with its flags in the sequencer input six clocks later
      strobe = clock % Spacing == 0;
      detector.tick(strobe, converted, 1280, 1'b1);
      if (strobe) converted = error > 255.0 ? 255 : $rtoi(error);
      if (detector.sample_valid) begin
        result = detector.sample;
        sample_valid = 1'b1;
        sample = make_sample(result.flags.step_event, result.flags.release_event,
                             result.flags.relock, result.flags.step_return,
                             result.flags.release_return, result.flags.sum, result.flags.past,
                             result.flags.slope);
      end
      @(negedge clk);
      sample_valid = 1'b0;
      if (mode == MODE_STEP) step_clocks++;
      if (mode == MODE_STEP && last_mode != MODE_STEP) step_entries++;
      last_mode = mode;
    end
  endtask

  // The first STEP and its follow-ons must carry the ramp to the target 3 cut
  task automatic test_slow_ramp();
    real undershoot_on;
    real undershoot_off;
    real peak;
    real cut;
    int step_entries;
    int step_clocks;
    int events;
    int ignored_entries;
    int ignored_clocks;
    real ignored_peak;

    ramp_run(0.0, 120.0, 1'b1, undershoot_on, step_entries, step_clocks, peak);
    events = model.step_count;
    apply_reset();
    ramp_run(0.0, 120.0, 1'b0, undershoot_off, ignored_entries, ignored_clocks, ignored_peak);
    cut = 100.0 * (1.0 - undershoot_on / undershoot_off);
    $display("120 A ramp: %0d STEP entries, %0d clocks of STEP, inductors peak at %.1f A",
             step_entries, step_clocks, peak);
    $display("undershoot %.1f mV with fast mode, %.1f mV without, cut %.1f %%", undershoot_on,
             undershoot_off, cut);
    check(events == 1, $sformatf("%0d confirmed steps for one slow ramp", events));
    check(step_entries >= 2 && step_entries <= 4, $sformatf(
          "%0d STEP entries for one slow ramp", step_entries));
    check(cut >= 35.0, $sformatf("undershoot cut %.1f %%", cut));
    check(peak < 1.2 * 120.0, $sformatf("inductors peaked at %.1f A for a 120 A load", peak));
  endtask

  // A ramp from 2 A by the given amount, of which the STEP chain must deliver
  // at least 75 % at all-on slew without a surplus above 20 % of the load
  task automatic ramp_served(input real amount);
    real undershoot;
    real peak;
    real served;
    int step_entries;
    int step_clocks;

    ramp_run(2.0, amount, 1'b1, undershoot, step_entries, step_clocks, peak);
    served = step_clocks * AllOnSlew * ClockSeconds;
    $display("2 to %.0f A ramp: %0d STEP entries, %0d clocks of STEP (%.1f A), peak %.1f A",
             2.0 + amount, step_entries, step_clocks, served, peak);
    check(model.step_count == 1, $sformatf("%0d confirmed steps for one ramp", model.step_count));
    check(served >= 0.75 * amount, $sformatf("STEP delivered %.1f A of a %.0f A step", served,
                                             amount));
    check(peak < 1.2 * (2.0 + amount), $sformatf("inductors peaked at %.1f A", peak));
  endtask

  // Follow-on STEP after a sized exit, from a relock sample that sizes above Q + minimum
  task automatic test_follow_on();
    int steps;

    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd0;

    // Entry at 20, second sample 30, so the STEP ends after 30 clocks. A quiet
    // sample is no probe, and a relock sample at 42 = Q + margin does not qualify.
    send(make_sample(.step(1), .sum(20), .past(0)));
    send(make_sample(.sum(30), .past(0)));
    send_quiet(1, 30);
    check(last_step() == 30 && exits[EXIT_SIZE] == 1, $sformatf("first STEP lasted %0d", last_step()));
    send(make_sample(.relock(1), .sum(42), .past(0)));
    check(entries[MODE_STEP] == 1, "probe at Q + margin started a follow-on");

    // At 43 it qualifies, and STEP shows in the fourth clock after the decision
    send(make_sample(.relock(1), .sum(43), .past(33)), 3);
    check(mode == MODE_LINEAR, "follow-on before its probe result");
    tick();
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "follow-on not entered");
    check(model.step_count == 1, "follow-on counted as a step");

    // Its entering size is 43 against the first reference, not the probe's past.
    // The next sample sizes 30, which lands at t = 16 and ends it at t = 29.
    tick(Spacing - 4);
    send(make_sample(.sum(30), .past(-99)));
    send_quiet(1, 30);
    check(last_step() == 30, $sformatf("follow-on lasted %0d, expected 30", last_step()));

    // The follow-on re-arms with Q = 30, and a return disarms it
    send(make_sample(.step_return(1), .sum(60), .past(0)));
    send(make_sample(.relock(1), .sum(90), .past(0)));
    check(entries[MODE_STEP] == 2, "follow-on after a return");
    send_quiet(2);

    // No follow-on after an exit by the return, the maximum or the entering size
    send(make_sample(.step(1), .sum(20), .past(0)));
    send(make_sample(.step_return(1), .sum(20), .past(0)));
    send(make_sample(.relock(1), .sum(90), .past(0)));
    check(entries[MODE_STEP] == 3, "follow-on after an exit by the return");
    send(make_sample(.step_return(1)));
    cfg.step_max_clocks = 8'd12;
    send(make_sample(.step(1), .sum(20), .past(0)));
    send(make_sample(.relock(1), .sum(90), .past(0)));
    check(entries[MODE_STEP] == 4 && exits[EXIT_MAX] == 1, "follow-on after an exit by the maximum");
    send(make_sample(.step_return(1)));
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd0;
    send(make_sample(.step(1), .sum(5), .past(0)));
    send(make_sample(.relock(1), .sum(90), .past(0)));
    check(entries[MODE_STEP] == 5 && last_step() == 8, "follow-on after a minimum STEP");
    send(make_sample(.step_return(1)));

    // A probe whose size lands after a release entry, or while disarmed, does nothing
    send(make_sample(.step(1), .sum(20), .past(0)));
    send(make_sample(.sum(24), .past(0)));
    send_quiet(1, 24);
    send(make_sample(.relock(1), .sum(90), .past(0)), 2);
    armed = 1'b0;
    tick();
    armed = 1'b1;
    tick(Spacing - 3);
    check(entries[MODE_STEP] == 6 && mode == MODE_LINEAR, "follow-on across a disarm");
    send(make_sample(.relock(1), .sum(90), .past(0)));
    check(entries[MODE_STEP] == 6, "follow-on armed again after a disarm");
    steps = entries[MODE_STEP];
    check(steps == 6, "six STEP entries");
  endtask

  // A follow-on keeps the reference of the STEP that started the chain. At the
  // defaults and eight phases the first STEP is sized 27 from a sum of 78, a
  // probe at 92 sizes 32 (not above 27 + 12) and one at 120 sizes 41. The
  // follow-on takes 41 at entry and 48 from a sum of 141, all against S_ref = 0.
  task automatic test_follow_on_chain();
    cfg = CfgDefault.fast;
    send(make_sample(.step(1), .relock(1), .sum(41), .past(0), .slope(7)));
    send(make_sample(.relock(1), .sum(78), .past(23), .slope(7)));
    send(make_sample(.relock(1), .sum(92), .past(41), .slope(7)));
    check(last_step() == 27 && entries[MODE_STEP] == 1, $sformatf(
          "first STEP lasted %0d, expected 27", last_step()));
    send(make_sample(.relock(1), .sum(120), .past(78), .slope(7)));
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "follow-on not entered");
    repeat (3) send(make_sample(.relock(1), .sum(141), .past(92), .slope(7)));
    check(last_step() == 48, $sformatf("follow-on lasted %0d, expected 48", last_step()));

    // The next probe at the same size is below the new Q + margin
    send(make_sample(.relock(1), .sum(141), .past(120), .slope(7)));
    send(make_sample(.step_return(1), .sum(141), .past(141)));
    check(entries[MODE_STEP] == 2 && model.step_count == 1, "chain did not end after one follow-on");
  endtask

  // One STEP of the reference tests: an entry at entry_sum and entry_past, then one later
  // sample at later_sum, which sets the length, and a return
  task automatic reference_step(input int entry_sum, input int entry_past, input int entry_size,
                                input int later_sum, input int quiet, input int length);
    send(make_sample(.step(1), .sum(entry_sum), .past(entry_past)), 1);
    check(model.last_size == entry_size, $sformatf(
          "entry at past %0d and sum %0d sized %0d, expected %0d", entry_past, entry_sum,
          model.last_size, entry_size));
    tick(Spacing - 1);
    send(make_sample(.sum(later_sum), .past(-99)));
    send_quiet(quiet, later_sum);
    check(last_step() == length, $sformatf("STEP from past %0d lasted %0d, expected %0d",
                                           entry_past, last_step(), length));
    send(make_sample(.step_return(1)));
    send_quiet(14);
  endtask

  // S_ref is past clamped at zero, because a past below zero means the output sat above the
  // setpoint and that surplus must not be sized as deficit. The entering sample still sizes
  // from d = sum - past, so whether its length can end the STEP does not depend on the clamp.
  task automatic test_step_reference();
    cfg = plain_cfg();

    // past < 0: 116 at entry, then 40 from the next sample (not 136)
    send(make_sample(.step(1), .sum(20), .past(-96)), 1);
    check(model.last_size == 116, $sformatf("entry at past -96 sized %0d, expected 116",
                                            model.last_size));
    tick(Spacing - 1);
    send(make_sample(.sum(40), .past(-99)));
    check(model.last_size == 40, $sformatf("sample after past -96 sized %0d, expected 40",
                                           model.last_size));
    send_quiet(3, 40);
    check(last_step() == 40, $sformatf("STEP from past -96 lasted %0d, expected 40", last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // At past -1 an entering d of 8 is at the minimum and ends the STEP
    send(make_sample(.step(1), .sum(7), .past(-1)));
    send_quiet(2, 30);
    check(last_step() == 8, $sformatf("entry at past -1 and sum 7 lasted %0d, expected 8",
                                      last_step()));
    send(make_sample(.step_return(1)));
    send_quiet(14);

    // An entering d of 9 waits, and the next sample sizes 30 (not 31)
    reference_step(8, -1, 9, 30, 2, 30);

    // The most negative past: d = 16389 at entry, then 40 from the next sample
    reference_step(5, -16384, 16389, 40, 3, 40);

    // past = 0: 20 at entry, then 35
    reference_step(20, 0, 20, 35, 3, 35);

    // past > 0 is taken as it is: 40 - 10 = 30 at entry, then 55 - 10 = 45
    reference_step(40, 10, 30, 55, 3, 45);

    // Default gains at past -96 and sum 20. The entry sizes (21 x 116 + 32) >>> 6 = 38, so it
    // cannot end the STEP. The next sample at sum 20 sizes 7 against zero, and its length of 8
    // lands at t = 20 and ends the STEP there.
    cfg = CfgDefault.fast;
    send(make_sample(.step(1), .sum(20), .past(-96)), 1);
    check(model.last_size == 38, $sformatf("default gains sized %0d at entry, expected 38",
                                           model.last_size));
    tick(Spacing - 1);
    send(make_sample(.sum(20), .past(-99)));
    check(model.last_size == 7, $sformatf("default gains sized %0d after entry, expected 7",
                                          model.last_size));
    send_quiet(2, 20);
    check(last_step() == 20, $sformatf("default gains at past -96 gave %0d clocks, expected 20",
                                       last_step()));
    check(exits[EXIT_SIZE] == 7, $sformatf("%0d exits by size, expected 7", exits[EXIT_SIZE]));
  endtask

  // A chain that starts at past -50 sizes its entering sample from d = 55, and its later
  // samples, its probes and its follow-ons against S_ref = 0
  task automatic test_follow_on_reference();
    cfg = plain_cfg();
    cfg.lockout_clocks = 10'd0;

    // First STEP: 55 at entry, which waits (5 from zero would have ended it), then 30 from the
    // next sample
    send(make_sample(.step(1), .sum(5), .past(-50)), 1);
    check(model.last_size == 55, $sformatf("entry at past -50 sized %0d, expected 55",
                                           model.last_size));
    tick(Spacing - 1);
    send(make_sample(.sum(30), .past(-99)));
    send_quiet(1, 30);
    check(last_step() == 30 && exits[EXIT_SIZE] == 1, $sformatf(
          "first STEP lasted %0d, expected 30", last_step()));

    // A probe at 42 = Q + margin does not qualify, one at 43 does
    send(make_sample(.relock(1), .sum(42), .past(0)));
    check(entries[MODE_STEP] == 1, "probe at Q + margin started a follow-on");
    send(make_sample(.relock(1), .sum(43), .past(33)), 3);
    tick();
    check(mode == MODE_STEP && entries[MODE_STEP] == 2, "first follow-on not entered");

    // Its later samples size 50
    tick(Spacing - 4);
    send(make_sample(.sum(50), .past(-99)));
    send_quiet(2, 50);
    check(last_step() == 50, $sformatf("first follow-on lasted %0d, expected 50", last_step()));

    // The next follow-on needs more than 62, and with no sample in it its entering size of 63
    // ends it
    send(make_sample(.relock(1), .sum(62), .past(0)));
    check(entries[MODE_STEP] == 2, "probe at the new Q + margin started a follow-on");
    send(make_sample(.relock(1), .sum(63), .past(50)), 3);
    tick();
    check(mode == MODE_STEP && entries[MODE_STEP] == 3, "second follow-on not entered");
    tick(70);
    check(last_step() == 63, $sformatf("second follow-on lasted %0d, expected 63", last_step()));
    check(model.step_count == 1, $sformatf("%0d steps counted, expected 1", model.step_count));
  endtask

  // Random flags, settings, arming and resets
  task automatic test_random(int samples);
    cfg = CfgDefault.fast;
    for (int k = 0; k < samples; k++) begin
      detect_sample_t value;
      int roll;

      roll = int'(random_below(100));
      value = make_sample(
          .step(roll < 12), .release_event(roll >= 12 && roll < 20), .relock(random_below(8) == 0),
          .step_return(random_below(3) == 0), .release_return(random_below(3) == 0),
          .sum(int'(random_below(32768)) - 16384), .past(int'(random_below(32768)) - 16384),
          .slope(int'(random_below(65536)) - 32768));
      if (random_below(2) == 0) begin
        value.sum = $bits(value.sum)'(int'(value.past) + int'(random_below(400)) - 100);
        value.slope = $bits(value.slope)'(int'(random_below(400)) - 100);
      end
      if (random_below(30) == 0) armed = !armed;
      if (random_below(60) == 0) cfg.enable = !cfg.enable;
      if (random_below(40) == 0) populated = phase_count_t'(random_below(16));
      if (random_below(20) == 0) begin
        cfg.step_min_clocks = short_clocks_t'(random_below(40));
        cfg.step_max_clocks = short_clocks_t'(random_below(256));
        cfg.release_max_clocks = long_clocks_t'(random_below(600));
        cfg.lockout_clocks = long_clocks_t'(random_below(400));
        cfg.step_gain = gain_t'(random_below(256));
        cfg.slope_gain = gain_t'(random_below(256));
        cfg.follow_margin = short_clocks_t'(random_below(64));
      end
      if (random_below(300) == 0) begin
        #(HalfPeriod / 2);
        apply_reset(1 + int'(random_below(3)));
      end
      send(value, Spacing + (random_below(4) == 0 ? int'(random_below(200)) : 0));
    end
    check(entries[MODE_STEP] > 10 && entries[MODE_RELEASE] > 10 && relock_entries > 0,
          $sformatf("random run entered STEP %0d, RELEASE %0d, relock %0d times",
                    entries[MODE_STEP], entries[MODE_RELEASE], relock_entries));
    check(exits[EXIT_RETURN] > 0 && exits[EXIT_SIZE] > 0 && exits[EXIT_MAX] > 0 &&
          exits[EXIT_DISARM] > 0, "random run saw every exit reason");
  endtask

  initial begin
    model = new();
    entries[MODE_STEP] = 0;
    entries[MODE_RELEASE] = 0;
    exits[EXIT_RETURN] = 0;
    exits[EXIT_SIZE] = 0;
    exits[EXIT_MAX] = 0;
    exits[EXIT_DISARM] = 0;
    watchdog_clocks = 2_000_000;
    read_test_args("random", 1);
    cfg = CfgDefault.fast;

    tick(2);
    rst_n = 1'b1;
    tick();

    case (test_name)
      "step_sizing":  test_step_sizing();
      "step_times":   test_step_times();
      "step_populated": test_step_populated();
      "step_exits":   test_step_exits();
      "step_reentry": test_step_reentry();
      "release":      test_release();
      "lockout":      test_lockout();
      "relock":       test_relock();
      "deferred_step": test_deferred_step();
      "relock_in_lockouts": test_relock_in_lockouts();
      "release_recovery": test_release_recovery();
      "deferred_entry": test_deferred_entry();
      "deferred_after_release": test_deferred_after_release();
      "relock_on_return": test_relock_on_return();
      "rise_in_release_lockout": test_rise_in_release_lockout();
      "disable":      test_disable();
      "disarm":       test_disarm();
      "reset":        test_reset();
      "slow_ramp":    test_slow_ramp();
      "follow_on":    test_follow_on();
      "follow_on_chain": test_follow_on_chain();
      "follow_on_reference": test_follow_on_reference();
      "step_reference": test_step_reference();
      "ramp_122a":    ramp_served(120.0);
      "ramp_82a":     ramp_served(80.0);
      "random":       test_random(3000);
      default:        fail({"unknown test ", test_name});
    endcase

    tick(4);
    check(compared_clocks > 0, "nothing was compared");
    $display("compared %0d clocks, STEP entered %0d times, RELEASE %0d, relock %0d", compared_clocks,
             entries[MODE_STEP], entries[MODE_RELEASE], relock_entries);
    finish_test();
  end

endmodule
// verilator coverage_on
