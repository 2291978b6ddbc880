// Directed and random tests of tb_phase_mgr

// Count and flag as the model holds them, checked against an expectation
// that the test works out itself
task automatic expect_state(int n, bit drop_flag, string what);
  check(model.n == n && model.dropping == drop_flag, $sformatf(
        "%s: model at %0d phases, dropping %0b, expected %0d and %0b",
        what,
        model.n,
        model.dropping,
        n,
        drop_flag
        ));
endtask

// Add exactly above N x add_level and drop exactly below (N - 1) x drop_level
task automatic test_add_drop_levels();
  int level;

  cfg.dwell_cycles = 16'd1;
  restart();
  expect_state(NumPhases, 0, "after reset and ON");

  // Adds from one phase up, the first one from a populated count of one
  reach_count(1);
  for (int n = 1; n < NumPhases; n++) begin
    level = n * int'(cfg.add_level);
    settle_filter(level);
    single_cycle_start();
    expect_state(n, 0, $sformatf("filtered current at the add level of %0d phases", n));
    settle_filter(level + 1);
    single_cycle_start();
    expect_state(n + 1, 0, $sformatf("one code above the add level of %0d phases", n));
  end
  settle_filter(2000);
  wait_cycles_alone(3);
  expect_state(NumPhases, 0, "far above the add level at the populated count");

  // Drops from eight down to the floor, each completed by a zero sample
  for (int n = NumPhases; n > int'(MinActivePhases); n--) begin
    level = (n - 1) * int'(cfg.drop_level);
    settle_filter(level);
    wait_cycles_alone(2);
    expect_state(n, 0, $sformatf("filtered current at the drop level of %0d phases", n));
    settle_filter(level - 1);
    single_cycle_start();
    expect_state(n, 1, $sformatf("one code below the drop level of %0d phases", n));
    request_sample[n-1] = 1'b1;
    request_code[n-1] = 1;
    step();
    single_cycle_start();
    expect_state(n - 1, 0, $sformatf("zero sample of phase %0d", n - 1));
  end
  settle_filter(0);
  wait_cycles_alone(4);
  expect_state(MinActivePhases, 0, "no drop below the floor");
endtask

task automatic wait_cycles_alone(int count);
  repeat (count) single_cycle_start();
endtask

// No change anywhere inside the band between the two levels
task automatic test_hysteresis();
  int low;
  int high;
  int value;

  cfg.dwell_cycles = 16'd1;
  restart();
  for (int n = NumPhases; n >= 1; n--) begin
    reach_count(n);
    low  = (n > int'(MinActivePhases)) ? (n - 1) * int'(cfg.drop_level) : 0;
    high = (n < NumPhases) ? n * int'(cfg.add_level) : 2000;
    for (int trial = 0; trial < 6; trial++) begin
      case (trial)
        0: value = low;
        1: value = high;
        default: value = low + int'(random_below(high - low + 1));
      endcase
      // Samples carry the same current, since adds follow the samples
      foreach (phase_code[k]) phase_code[k] = value / n + (k < value % n ? 1 : 0);
      settle_filter(value);
      cycles_on = 1'b1;
      wait_cycles(5);
      cycles_on = 1'b0;
      expect_state(n, 0, $sformatf("%0d phases with the filtered current at %0d", n, value));
    end
  end
  foreach (phase_code[k]) phase_code[k] = 40;
endtask

// The earliest drop comes at the dwell-th cycle start after ON or a change
task automatic test_dwell();
  int dwell_settings[] = '{0, 1, 2, 3, 7, 40};
  int seen;
  foreach (dwell_settings[i]) begin
    cfg.dwell_cycles = dwell_t'(dwell_settings[i]);
    restart();

    // Counted from ON
    settle_filter(0);
    seen = 0;
    while (!model.dropping && seen < 100) begin
      single_cycle_start();
      seen++;
    end
    check(seen == (dwell_settings[i] > 1 ? dwell_settings[i] : 1), $sformatf(
          "dwell %0d: first drop at cycle start %0d after ON", dwell_settings[i], seen));

    // Counted from an add that cancels the drop at C0
    settle_filter(NumPhases * int'(cfg.add_level) + 1);
    single_cycle_start();
    expect_state(NumPhases, 0, "cancel");
    settle_filter(0);
    seen = 0;
    while (!model.dropping && seen < 100) begin
      single_cycle_start();
      seen++;
    end
    check(seen == (dwell_settings[i] > 1 ? dwell_settings[i] : 1), $sformatf(
          "dwell %0d: drop at cycle start %0d after the cancel", dwell_settings[i], seen));

    // Counted from a completed drop
    request_sample[NumPhases-1] = 1'b1;
    request_code[NumPhases-1] = 1;
    step();
    single_cycle_start();
    expect_state(NumPhases - 1, 0, "drop completed");
    seen = 0;
    while (!model.dropping && seen < 100) begin
      single_cycle_start();
      seen++;
    end
    check(seen == (dwell_settings[i] > 1 ? dwell_settings[i] : 1), $sformatf(
          "dwell %0d: next drop at cycle start %0d after the last", dwell_settings[i], seen));
  end
endtask

// From eight phases with no load, drops come one at a time, a dwell apart
task automatic test_one_drop_per_dwell();
  int starts[$];
  cfg.dwell_cycles = 16'd6;
  cfg.drop_timeout_cycles = 8'd2;
  restart();
  settle_filter(0);
  cycles_on = 1'b1;
  shortest_dwell = 1 << 30;
  repeat (NumPhases * 10 + 20) wait_cycle_start();
  cycles_on = 1'b0;
  wait_clocks(2);
  expect_state(MinActivePhases, 0, "after the drops");
  check(drops == NumPhases - MinActivePhases, $sformatf(
        "%0d drops, expected %0d", drops, NumPhases - MinActivePhases));
  check(shortest_dwell >= 6, $sformatf("a drop started %0d cycle starts after a change",
                                       shortest_dwell));
  check(timeouts == drops, "drops without a zero sample must all time out");
endtask

// Only a sample of the leaving phase from 1 to zero_level - 1, taken while
// the flag is set and before the cycle start, ends a drop
task automatic test_drop_zero_level();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd200;
  cfg.zero_level = 8'd8;
  restart();
  reach_count(5);

  // A zero sample in the clock that starts the drop does not count
  settle_filter(4 * int'(cfg.drop_level) - 1);
  request_cycle_start = 1'b1;
  request_sample[4] = 1'b1;
  request_code[4] = 1;
  step();
  step();
  expect_state(5, 1, "drop started");
  single_cycle_start();
  expect_state(5, 1, "sample taken in the start clock");

  // At the level, and below it on another phase
  request_sample[4] = 1'b1;
  request_code[4] = 8;
  request_sample[3] = 1'b1;
  request_code[3] = 1;
  step();
  single_cycle_start();
  expect_state(5, 1, "sample at zero_level, and a low sample of phase 3");

  // A code of 0 may hide a negative current and ends nothing
  request_sample[4] = 1'b1;
  request_code[4] = 0;
  step();
  single_cycle_start();
  expect_state(5, 1, "code of 0 from the leaving phase");

  // Below it in the cycle-start clock counts from the next cycle start
  request_cycle_start = 1'b1;
  request_sample[4] = 1'b1;
  request_code[4] = 7;
  step();
  step();
  expect_state(5, 1, "zero sample in the cycle-start clock");
  single_cycle_start();
  expect_state(4, 0, "zero sample seen at the next cycle start");

  // A cancel by a rising load, then a zero sample before a new drop is ignored
  wait_clocks(3);
  settle_filter(3 * int'(cfg.drop_level) - 1);
  single_cycle_start();
  expect_state(4, 1, "second drop started");
  settle_filter(4 * int'(cfg.add_level) + 1);
  single_cycle_start();
  // The prediction that cancels the drop adds a phase in the next clock
  expect_state(5, 0, "drop cancelled by the add level, and a phase added");
  check(cancels == 1, "cancel not seen");
  request_sample[4] = 1'b1;
  request_code[4] = 1;
  step();
  settle_filter(4 * int'(cfg.drop_level) - 1);
  single_cycle_start();
  expect_state(5, 1, "third drop started");
  single_cycle_start();
  expect_state(5, 1, "a zero sample from before the drop ends nothing");
endtask

// With no zero sample the drop ends at the time-out-th cycle start
task automatic test_drop_timeout();
  int timeout_settings[] = '{0, 1, 2, 5, 17};
  int seen;
  int level;
  cfg.dwell_cycles = 16'd1;
  samples_on = 1'b1;

  // Samples that carry the filtered current, so their rise adds nothing
  level = 7 * int'(cfg.drop_level) - 1;
  foreach (phase_code[k]) phase_code[k] = level / NumPhases + (k < level % NumPhases ? 1 : 0);
  foreach (timeout_settings[i]) begin
    cfg.drop_timeout_cycles = timeout_t'(timeout_settings[i]);
    restart();
    settle_filter(level);
    cycles_on = 1'b1;
    while (!model.dropping) step();
    seen = 0;
    while (model.dropping && seen < 40) begin
      wait_cycle_start();
      seen++;
      step();
    end
    cycles_on = 1'b0;
    check(seen == (timeout_settings[i] > 1 ? timeout_settings[i] : 1), $sformatf(
          "time-out %0d: drop ended at cycle start %0d", timeout_settings[i], seen));
    expect_state(7, 0, "after the time-out");
  end
endtask

// STEP sets every populated phase at once and the phases stay after it
task automatic test_set_all();
  cfg.dwell_cycles = 16'd5;
  cfg.drop_timeout_cycles = 8'd50;
  restart();
  reach_count(3);

  // In the middle of a drop, away from any cycle start
  settle_filter(0);
  single_cycle_start();
  wait_cycles_alone(5);
  expect_state(3, 1, "drop in progress");
  wait_clocks(5);
  set_all = 1'b1;
  step();
  set_all = 1'b0;
  expect_state(NumPhases, 0, "clock after set_all");

  // Kept after exit until a full dwell has passed
  cycles_on = 1'b1;
  cycle_phase = 3;
  wait_cycles(4);
  expect_state(NumPhases, 0, "four cycle starts after set_all");
  wait_cycles(1);
  step();
  expect_state(NumPhases, 1, "drop after the dwell");

  // From a single active phase
  reach_count(1);
  set_all = 1'b1;
  step();
  set_all = 1'b0;
  expect_state(NumPhases, 0, "clock after set_all from one phase");
  wait_clocks(3);

  // Held high over cycle starts, with freeze, from a lower populated count
  populated = 4'd6;
  step();
  expect_state(6, 0, "populated lowered");
  reach_count(3);
  set_all = 1'b1;
  freeze = 1'b1;
  cycles_on = 1'b1;
  wait_cycles(3);
  expect_state(6, 0, "set_all held");
  set_all = 1'b0;
  wait_cycles(2);
  freeze = 1'b0;
  expect_state(6, 0, "after set_all and freeze");
  cycles_on = 1'b0;
  wait_clocks(2);
endtask

// Freeze defers every change, clears a drop, and the dwell starts at its end
task automatic test_freeze();
  int pulses[] = '{1, 2, 24, 100};
  cfg.dwell_cycles = 16'd3;
  cfg.drop_timeout_cycles = 8'd50;
  restart();
  reach_count(4);

  // Add deferred
  settle_filter(4 * int'(cfg.add_level) + 20);
  freeze = 1'b1;
  wait_cycles_alone(3);
  expect_state(4, 0, "add during freeze");
  freeze = 1'b0;
  single_cycle_start();
  expect_state(5, 0, "add after freeze");

  // Drop cleared and restarted only a dwell after each exit
  settle_filter(0);
  wait_cycles_alone(3);
  expect_state(5, 1, "drop in progress");
  foreach (pulses[i]) begin
    freeze = 1'b1;
    wait_clocks(pulses[i]);
    expect_state(5, 0, $sformatf("freeze of %0d clocks", pulses[i]));
    freeze = 1'b0;
    wait_cycles_alone(2);
    expect_state(5, 0, "two cycle starts after the exit");
    single_cycle_start();
    expect_state(5, 1, "drop a dwell after the exit");
  end

  // Freeze over a cycle start that would end the drop
  request_sample[4] = 1'b1;
  request_code[4] = 1;
  step();
  freeze = 1'b1;
  single_cycle_start();
  freeze = 1'b0;
  expect_state(5, 0, "zero sample before freeze");
endtask

// The populated count bounds every rule
task automatic test_populated_bound();
  cfg.dwell_cycles = 16'd1;
  restart();
  settle_filter(2000);
  for (int p = NumPhases; p >= 1; p--) begin
    populated = phase_count_t'(p);
    step();
    step();
    expect_state(p, 0, $sformatf("populated %0d", p));
    wait_cycles_alone(3);
    expect_state(p, 0, $sformatf("no add past populated %0d", p));
  end

  // One populated phase never drops
  settle_filter(0);
  wait_cycles_alone(4);
  expect_state(1, 0, "populated 1 at no load");

  // Raised again, 250 A needs every phase at one cycle start
  populated = 4'd8;
  settle_filter(2000);
  single_cycle_start();
  expect_state(NumPhases, 0, "add after populated raised");

  // Lowered in the middle of a drop
  settle_filter(0);
  wait_cycles_alone(2);
  expect_state(NumPhases, 1, "drop in progress");
  populated = 4'd5;
  step();
  step();
  expect_state(5, 0, "populated lowered during a drop");
endtask

// Outside ON, or disabled, the count is the populated count
task automatic test_not_on();
  seq_state_e states[] = '{SEQ_SOFT_STOP, SEQ_FAULT, SEQ_OFF, SEQ_SOFT_START};
  cfg.dwell_cycles = 16'd1;
  restart();
  foreach (states[i]) begin
    reach_count(3);
    seq_state = states[i];
    step();
    step();
    expect_state(NumPhases, 0, $sformatf("state %s", states[i].name()));
    settle_filter(0);
    wait_cycles_alone(4);
    expect_state(NumPhases, 0, $sformatf("no drop in %s", states[i].name()));
    seq_state = SEQ_ON;
    step();
  end
  reach_count(3);
  cfg.enable = 1'b0;
  step();
  step();
  expect_state(NumPhases, 0, "phase.enable 0");
  wait_cycles_alone(4);
  cfg.enable = 1'b1;
  step();
endtask

// Reset in the middle of a drop, and every input in the first clock after
task automatic test_reset_mid_drop();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd100;
  for (int variant = 0; variant < 4; variant++) begin
    restart();
    reach_count(6);
    settle_filter(0);
    wait_cycles_alone(2);
    expect_state(6, 1, "drop in progress");
    rst_n = 1'b0;
    step();
    check(int'(active_count) == NumPhases && dropping == 1'b0, "count and flag not reset");
    step();
    rst_n = 1'b1;

    // First clock after reset
    request_cycle_start = 1'b1;
    request_total = 1'b1;
    request_total_code = 2000;
    request_sample = '1;
    foreach (request_code[k]) request_code[k] = 0;
    set_all = variant == 1;
    freeze = variant == 2;
    seq_state = (variant == 3) ? SEQ_OFF : SEQ_ON;
    step();
    set_all = 1'b0;
    freeze = 1'b0;
    seq_state = SEQ_ON;
    wait_clocks(4);
    single_cycle_start();
    check(model.filtered() == 2000 / 16, "first-clock total strobe not in the filter");
    wait_clocks(4);
  end
endtask

// A VID rise sets every populated phase for as long as it lasts, and the
// dwell starts afresh at its end
task automatic test_vid_rise();
  int seen;
  int starts_before;
  cfg.dwell_cycles = 16'd5;
  cfg.drop_timeout_cycles = 8'd50;
  restart();
  reach_count(3);

  // Into a drop in progress, away from any cycle start
  settle_filter(0);
  single_cycle_start();
  wait_cycles_alone(5);
  expect_state(3, 1, "drop in progress");
  wait_clocks(5);
  vid_rise = 1'b1;
  step();
  expect_state(NumPhases, 0, "clock after the rise starts");

  // Held over cycle starts with no load, no drop starts
  starts_before = drop_starts;
  cycles_on = 1'b1;
  cycle_phase = 5;
  wait_cycles(12);
  expect_state(NumPhases, 0, "rise held over twelve cycle starts");
  check(drop_starts == starts_before, "a drop started during the rise");

  // The earliest drop comes at the dwell-th cycle start after the end
  vid_rise = 1'b0;
  wait_cycles(4);
  expect_state(NumPhases, 0, "four cycle starts after the rise");
  wait_cycles(1);
  expect_state(NumPhases, 1, "drop at the fifth cycle start after the rise");

  // A one-clock rise in the cycle-start clock ends that drop
  wait_clocks(3);
  while (cycle_phase != cycle_clocks - 1) step();
  vid_rise = 1'b1;
  step();
  vid_rise = 1'b0;
  check(cycle_start === 1'b1, "the one-clock rise missed the cycle start");
  expect_state(NumPhases, 0, "one-clock rise at a cycle start");
  seen = 0;
  while (!model.dropping && seen < 100) begin
    wait_cycle_start();
    seen++;
  end
  check(seen == 5, $sformatf("drop at cycle start %0d after a one-clock rise, expected 5", seen));
  cycles_on = 1'b0;
  wait_clocks(2);

  // Over a freeze, and with a lower populated count
  reach_count(2);
  populated = 4'd6;
  freeze = 1'b1;
  step();
  expect_state(2, 0, "frozen at two phases");
  vid_rise = 1'b1;
  step();
  expect_state(6, 0, "rise during a freeze with six populated");
  set_all = 1'b1;
  wait_clocks(3);
  set_all = 1'b0;
  vid_rise = 1'b0;
  wait_clocks(3);
  freeze = 1'b0;
  populated = 4'd8;
  wait_cycles_alone(2);
  expect_state(6, 0, "populated raised after the rise, no load");
  populated = 4'd4;
  vid_rise = 1'b1;
  step();
  vid_rise = 1'b0;
  expect_state(4, 0, "rise with the count above the populated count");
  wait_clocks(2);
endtask

// The floor under and after a VID rise
task automatic test_vid_rise_floor();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd2;
  cfg.min_active = 4'd3;
  restart();
  reach_count(3);

  // From the floor to every phase, and shed back to the floor only
  vid_rise = 1'b1;
  step();
  vid_rise = 1'b0;
  expect_state(NumPhases, 0, "rise from the floor");
  settle_filter(0);
  cycles_on = 1'b1;
  wait_cycles(60);
  cycles_on = 1'b0;
  wait_clocks(2);
  expect_state(3, 0, "shed back to the floor after the rise");

  // A rise in the cycle-start clock of an add to a raised floor wins
  cfg.min_active = 4'd5;
  step();
  request_cycle_start = 1'b1;
  vid_rise = 1'b1;
  step();
  vid_rise = 1'b0;
  expect_state(NumPhases, 0, "rise at a cycle start under a raised floor");
  cycles_on = 1'b1;
  wait_cycles(60);
  cycles_on = 1'b0;
  wait_clocks(2);
  expect_state(5, 0, "shed back to the raised floor");

  // A floor above the populated count
  cfg.min_active = 4'd8;
  populated = 4'd6;
  step();
  expect_state(5, 0, "floor of 8 with six populated, before a cycle start");
  vid_rise = 1'b1;
  step();
  vid_rise = 1'b0;
  expect_state(6, 0, "rise with the floor above six populated");
  wait_cycles_alone(4);
  expect_state(6, 0, "held at the populated count after the rise");

  // Floor of one
  cfg.min_active = 4'd1;
  populated = 4'd8;
  reach_count(1);
  vid_rise = 1'b1;
  cycles_on = 1'b1;
  wait_cycles(3);
  vid_rise = 1'b0;
  expect_state(NumPhases, 0, "rise held from one phase");
  wait_cycles(80);
  cycles_on = 1'b0;
  wait_clocks(2);
  expect_state(1, 0, "shed back to one phase after the rise");
endtask

// Random stimulus against the model
// Phase samples that carry the total, shared by the active phases
function automatic void share_load();
  int count;
  count = (model.n > 0) ? model.n : 1;
  foreach (phase_code[k]) phase_code[k] = clip_code(total_code / count);
endfunction

task automatic test_random();
  int runs;
  int pick;
  int level;
  int ramp_to;
  bit floor_on;
  bit rise_on;
  if (!$value$plusargs("RUNS=%d", runs)) runs = 600;
  if (!$value$plusargs("FLOOR=%d", floor_on)) floor_on = 1'b0;
  if (!$value$plusargs("RISE=%d", rise_on)) rise_on = 1'b0;
  cycle_clocks = 16 + int'(random_below(24));
  phase_jitter = 4;
  restart();
  cycles_on = 1'b1;
  total_code = 400;
  for (int run = 0; run < runs; run++) begin
    pick = int'(random_below(100));
    if (pick < 30) begin
      // Load move, slow or sudden
      ramp_to = int'(random_below(NumPhases * int'(cfg.add_level) + 100));
      if (model.dropping && random_below(2) == 0) begin
        // A load rise that should cancel the drop in progress
        total_code = 2 * model.n * int'(cfg.add_level) + 60;
        if (total_code > 2040) total_code = 2040;
        share_load();
        wait_cycles(1 + random_below(20));
      end else begin
        repeat (1 + random_below(40)) begin
          total_code += (ramp_to - total_code) / 4;
          share_load();
          wait_cycle_start();
        end
      end
    end else if (pick < 42) begin
      // Leaving phase current toward zero or not
      foreach (phase_code[k]) phase_code[k] = int'(random_below(3)) == 0 ? int'(random_below(12)) : 30 + int'(random_below(60));
      wait_cycles(1 + random_below(6));
    end else if (pick < 50) begin
      set_all = 1'b1;
      freeze = 1'b1;
      wait_clocks(1 + random_below(60));
      set_all = 1'b0;
      wait_clocks(random_below(200));
      freeze = 1'b0;
    end else if (pick < 56) begin
      freeze = 1'b1;
      wait_clocks(1 + random_below(3 * cycle_clocks));
      freeze = 1'b0;
    end else if (pick < 62) begin
      populated = phase_count_t'(1 + random_below(NumPhases));
      wait_cycles(1 + random_below(8));
    end else if (pick < 70) begin
      // Settings, written at any clock
      level = 16 + int'(random_below(120));
      cfg.add_level = isense_sum_t'(level);
      cfg.drop_level = isense_sum_t'(random_below(level));
      cfg.dwell_cycles = dwell_t'(random_below(8));
      cfg.zero_level = isense_t'(random_below(20));
      cfg.drop_timeout_cycles = timeout_t'(random_below(40));
      if (floor_on)
        cfg.min_active = phase_count_t'((random_below(4) == 0) ? 1 + random_below(NumPhases) : 1);
      wait_clocks(random_below(2 * cycle_clocks));
    end else if (pick < 74) begin
      seq_state = seq_state_e'(random_below(5));
      wait_clocks(1 + random_below(3 * cycle_clocks));
      seq_state = SEQ_ON;
    end else if (pick < 77) begin
      cfg.enable = 1'b0;
      wait_clocks(1 + random_below(2 * cycle_clocks));
      cfg.enable = 1'b1;
    end else if (pick < 80) begin
      // Reset pin at any clock, with inputs running through it
      rst_n = 1'b0;
      wait_clocks(1 + random_below(4));
      rst_n = 1'b1;
      if (random_below(2) == 0) request_cycle_start = 1'b1;
      if (random_below(2) == 0) begin
        request_total = 1'b1;
        request_total_code = int'(random_below(2048));
      end
    end else if (rise_on && pick < 88) begin
      // VID rise of any length, at any clock
      vid_rise = 1'b1;
      wait_clocks(1 + random_below(pick < 84 ? 4 : 20 * cycle_clocks));
      vid_rise = 1'b0;
      wait_cycles(random_below(4));
    end else begin
      wait_cycles(1 + random_below(10));
    end
  end
  cycles_on = 1'b0;
  wait_clocks(4);
  check(!rise_on || rise_clocks > 0, "random run had no VID rise");
  check(adds > 10 && drops > 10 && drop_starts > 10 && set_alls > 0 && freezes > 0,
        "random run did not reach every rule");
  check(timeouts > 0 && drops > timeouts && cancels > 0,
        "random run did not end drops every way");
endtask

// Shed from two phases to one and add back under a rising load
task automatic test_shed_to_one();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd50;
  restart();
  reach_count(2);
  settle_filter(int'(cfg.drop_level) - 1);
  single_cycle_start();
  expect_state(2, 1, "drop from two phases");
  request_sample[1] = 1'b1;
  request_code[1] = 1;
  step();
  single_cycle_start();
  expect_state(1, 0, "one phase left");
  settle_filter(0);
  wait_cycles_alone(4);
  expect_state(1, 0, "no drop below one phase");
  for (int n = 1; n < NumPhases; n++) begin
    settle_filter(n * int'(cfg.add_level) + 1);
    single_cycle_start();
    expect_state(n + 1, 0, $sformatf("add from %0d phases", n));
  end
endtask

// The floor stops drops, and a floor above the count raises it by one per cycle start
task automatic test_min_active();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd50;
  restart();

  // Written above the count, with no load
  reach_count(2);
  settle_filter(0);
  cfg.min_active = 4'd4;
  step();
  single_cycle_start();
  expect_state(3, 0, "floor of 4 from two phases, first cycle start");
  single_cycle_start();
  expect_state(4, 0, "floor of 4, second cycle start");
  wait_cycles_alone(4);
  expect_state(4, 0, "held at the floor with no load");

  // Lowered below the count, the dwell has passed already
  cfg.min_active = 4'd2;
  step();
  single_cycle_start();
  expect_state(4, 1, "drop at the first cycle start under a lower floor");

  // Raised to the count during a drop whose leaving phase is ready
  request_sample[3] = 1'b1;
  request_code[3] = 1;
  step();
  cfg.min_active = 4'd4;
  step();
  single_cycle_start();
  expect_state(4, 0, "drop cancelled by the floor");
  wait_cycles_alone(3);
  expect_state(4, 0, "no drop at the floor");

  // Above the populated count, then the populated count raised
  cfg.min_active = 4'd8;
  populated = 4'd5;
  step();
  single_cycle_start();
  expect_state(5, 0, "floor of 8 with five populated");
  wait_cycles_alone(3);
  expect_state(5, 0, "held at the populated count");
  populated = 4'd8;
  step();
  for (int n = 6; n <= NumPhases; n++) begin
    single_cycle_start();
    expect_state(n, 0, "floor of 8 after populated raised");
  end

  // No raise while frozen
  cfg.min_active = 4'd1;
  reach_count(1);
  cfg.min_active = 4'd3;
  freeze = 1'b1;
  wait_cycles_alone(3);
  expect_state(1, 0, "floor raised during freeze");
  freeze = 1'b0;
  single_cycle_start();
  expect_state(2, 0, "first cycle start after freeze");
  single_cycle_start();
  expect_state(3, 0, "second cycle start after freeze");
endtask

// A load ramp of 15 A/us from one phase, seen once per switching cycle
task automatic test_add_jump();
  cfg.dwell_cycles = 16'd750;
  restart();
  populated = 4'd4;
  step();
  reach_count(1);

  // 10 A, then 30 A in the next snapshot, 20 A further on each time
  settle_filter(80);
  single_cycle_start();
  expect_state(1, 0, "10 A on one phase");
  settle_filter(240);
  single_cycle_start();
  expect_state(3, 0, "30 A from one phase, two added at once");
  settle_filter(400);
  single_cycle_start();
  expect_state(4, 0, "50 A from three phases, bounded by four populated");

  // Eight populated, 70 A from four phases
  populated = 4'd8;
  step();
  settle_filter(560);
  single_cycle_start();
  expect_state(6, 0, "70 A from four phases, two added at once");

  // Exactly at the add level of seven phases the jump stops at seven
  settle_filter(7 * int'(cfg.add_level));
  single_cycle_start();
  expect_state(7, 0, "at the add level of seven phases");
  settle_filter(2040);
  single_cycle_start();
  expect_state(8, 0, "full scale total");

  // From one phase straight to eight, and an add level of 0
  reach_count(1);
  settle_filter(7 * int'(cfg.add_level) + 1);
  single_cycle_start();
  expect_state(8, 0, "one code above the add level of seven phases, from one");
  cfg.add_level = '0;
  reach_count(1);
  settle_filter(1);
  single_cycle_start();
  expect_state(8, 0, "any load above an add level of 0 adds every phase");
endtask

// One strobe of each listed phase in this clock
task automatic strobe_codes(int codes[NumPhases], phase_mask_t phases);
  request_sample = phases;
  foreach (codes[k]) request_code[k] = codes[k];
  step();
endtask

// N after the clocks that follow a strobe, up to the clock that shows its add
task automatic expect_add_after_strobe(int held, int added, string what);
  repeat (2) begin
    expect_state(held, 0, what);
    step();
  end
  expect_state(held, 0, what);
  step();
  expect_state(added, 0, what);
endtask

// The add of the specification's example, and the first samples of the added phases
task automatic test_add_example();
  int codes[NumPhases];
  cfg.dwell_cycles = 16'd750;
  restart();
  reach_count(1);
  cycles_on = 1'b0;
  expect_state(1, 0, "one phase");

  // Phase 0 reaches 30 without a rise above 8 codes, then holds it
  foreach (codes[k]) codes[k] = 0;
  while (model.code[0] != 30) begin
    codes[0] = (model.code[0] < 22) ? model.code[0] + 8 : 30;
    strobe_codes(codes, phase_mask_t'(1));
  end
  strobe_codes(codes, phase_mask_t'(1));
  wait_clocks(4);
  expect_state(1, 0, "phase 0 at 30");

  // 112 after 30: r_0 = 82, E = 74 and A = 260, so N is 3 from the fourth clock
  codes[0] = 112;
  strobe_codes(codes, phase_mask_t'(1));
  check(model.predict(1) == 260, $sformatf("predicted total %0d, expected 260",
                                           model.predict(1)));
  expect_add_after_strobe(1, 3, "spec example of an add from one phase");

  // The added phases hold 0, so A = 112 + 2 x (74 - 16) and nothing adds again
  wait_clocks(4);
  check(model.predict(3) == 228, $sformatf("predicted total at three phases %0d, expected 228",
                                           model.predict(3)));
  expect_state(3, 0, "no second add from the same sample");

  // The first samples of the added phases count their rise from 0: phases 1
  // and 2 at 40 give E = -8 + 2 x 32 = 56 and A = 192 + 112 = 304, so N is 4
  codes[0] = 112;
  codes[1] = 40;
  codes[2] = 40;
  strobe_codes(codes, phase_mask_t'(8'h07));
  check(model.predict(3) == 304, $sformatf("first samples: predicted total %0d, expected 304",
                                           model.predict(3)));
  expect_add_after_strobe(3, 4, "first samples of the added phases");
endtask

// Demand from the duty command
// These tests check the ports at the clocks worked out from the
// specification, on top of the comparison with the model in every clock.
// DemandFeedforward is (970 x KffDefault) >> 16.
localparam int DemandFeedforward = 413;

task automatic duty_strobe(int u);
  duty_valid = 1'b1;
  duty = duty_t'(u);
  step();
  duty_valid = 1'b0;
endtask

task automatic expect_ports(int n, bit drop_flag, string what);
  check(int'(active_count) == n && dropping === drop_flag, $sformatf(
        "%s: %0d phases, dropping %0b, expected %0d and %0b", what, active_count, dropping, n,
        drop_flag));
endtask

// One strobe per eight clocks, the count checked in every clock
task automatic duty_strobes(int u, int strobes, int n, string what);
  repeat (strobes) begin
    duty_strobe(u);
    repeat (7) begin
      expect_ports(n, 1'b0, what);
      step();
    end
  end
endtask

// Strobes until the rules see the demand, the count held meanwhile
task automatic strobe_until_demand(int u, int n);
  int guard;
  guard = 0;
  while (!demand_pipe[0] && guard < 400) begin
    expect_ports(n, 1'b0, "before the demand");
    if (guard % 8 == 0) duty_strobe(u);
    else step();
    guard++;
  end
  check(demand_pipe[0], "no demand");
  expect_ports(n, 1'b0, "demand clock");
endtask

task automatic test_demand_add();
  cfg.dwell_cycles = 16'd750;
  restart();
  reach_count(1);
  check((longint'(vref) * longint'(kff)) >>> 16 == DemandFeedforward, "feedforward duty");

  // A filter that settles at the level itself adds nothing
  duty_strobes(DemandFeedforward + DemandLevel, 40, 1, "duty at the demand level");
  check(demand_value == DemandLevel - 1, $sformatf("settled demand %0d", demand_value));

  // One strobe past it, and every populated phase four clocks later
  duty_strobe(700);
  repeat (3) begin
    expect_ports(1, 1'b0, "strobe past the demand level");
    step();
  end
  expect_ports(8, 1'b0, "demand adds every populated phase");
  duty_strobes(2047, 8, 8, "demand at the populated count");

  // With four populated the demand stops there
  restart();
  populated = 4'd4;
  step();
  reach_count(2);
  strobe_until_demand(900, 2);
  step();
  expect_ports(4, 1'b0, "demand with four populated");
endtask

task automatic test_demand_hold();
  cfg.dwell_cycles = 16'd750;
  restart();
  reach_count(2);

  // Held through a freeze, taken in the clock after it
  freeze = 1'b1;
  duty_strobes(1500, 6, 2, "demand during freeze");
  freeze = 1'b0;
  expect_ports(2, 1'b0, "first clock after the freeze");
  step();
  expect_ports(8, 1'b0, "demand after the freeze");

  // A higher reference raises the feedforward duty to (1100 x KffDefault) >> 16 = 469
  vref = vref_t'(1100);
  restart();
  reach_count(2);
  duty_strobes(700, 20, 2, "feedforward duty 469");
  strobe_until_demand(469 + DemandLevel + 20, 2);
  step();
  expect_ports(8, 1'b0, "demand over the feedforward duty of 1100");
  vref = vref_t'(DemandVid);

  // And kff alike
  restart();
  reach_count(1);
  kff = coef_t'(2 * KffDefault);
  duty_strobes(1000, 20, 1, "kff doubled");
  kff = KffDefault;
  repeat (2) begin
    step();
    expect_ports(1, 1'b0, "kff back to reset");
  end
  step();
  expect_ports(8, 1'b0, "demand after kff");

  // Nothing with fast mode disabled
  restart();
  reach_count(1);
  fast_enable = 1'b0;
  duty_strobes(1500, 20, 1, "fast mode disabled");
  fast_enable = 1'b1;
  repeat (2) begin
    step();
    expect_ports(1, 1'b0, "fast mode enabled again");
  end
  step();
  expect_ports(8, 1'b0, "demand once fast mode is enabled");
endtask

// A fall of the reference holds the demand for 4096 clocks
task automatic test_demand_fall();
  cfg.dwell_cycles = 16'd750;
  restart();
  reach_count(1);
  vref = vref_t'(DemandVid + 1);
  step();

  // Fall in clock t, demand from the values of t + 4096, shown in t + 4099
  vref = vref_t'(DemandVid);
  for (int clocks = 1; clocks <= FallHoldClocks + 3; clocks++) begin
    if (clocks % 8 == 1) duty_strobe(1000);
    else step();
    expect_ports(1, 1'b0, $sformatf("t + %0d after a fall of the reference", clocks));
  end
  step();
  expect_ports(8, 1'b0, "demand after the hold");

  // A fall during the demand itself
  restart();
  reach_count(1);
  duty_strobes(DemandFeedforward + DemandLevel, 40, 1, "duty at the demand level");
  vref = vref_t'(DemandVid - 1);
  duty_strobe(DemandFeedforward + DemandLevel + 20);
  repeat (100) begin
    expect_ports(1, 1'b0, "demand held by a fall in the clock that raised it");
    step();
  end
endtask

task automatic test_demand_drop();
  cfg.dwell_cycles = 16'd1;
  cfg.drop_timeout_cycles = 8'd200;
  restart();
  reach_count(3);
  settle_filter(2 * int'(cfg.drop_level) - 1);
  single_cycle_start();
  expect_state(3, 1, "drop started");

  // The first demand clock cancels the drop, the next one adds
  duty_valid = 1'b1;
  duty = duty_t'(1500);
  while (!demand_pipe[0]) begin
    expect_ports(3, 1'b1, "dropping before the demand");
    step();
  end
  duty_valid = 1'b0;
  expect_ports(3, 1'b1, "demand clock");
  step();
  expect_ports(3, 1'b0, "drop cancelled by the demand");
  step();
  expect_ports(8, 1'b0, "demand adds after the cancel");
endtask

// Test dispatch
// Every group runs in a process of its own and so becomes a C++ function
// of its own, which keeps the generated files small. Verilator inlines
// every helper call into the test that makes it.
task automatic run_level_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "add_drop_levels": test_add_drop_levels();
    "add_jump": test_add_jump();
    "add_example": test_add_example();
    "demand_add": test_demand_add();
    "demand_hold": test_demand_hold();
    "demand_drop": test_demand_drop();
    "demand_fall": test_demand_fall();
    default: found = 1'b0;
  endcase
endtask

task automatic run_dwell_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hysteresis": test_hysteresis();
    "dwell": test_dwell();
    "one_drop_per_dwell": test_one_drop_per_dwell();
    default: found = 1'b0;
  endcase
endtask

task automatic run_drop_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "drop_zero_level": test_drop_zero_level();
    "drop_timeout": test_drop_timeout();
    default: found = 1'b0;
  endcase
endtask

task automatic run_step_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "set_all": test_set_all();
    default: found = 1'b0;
  endcase
endtask

task automatic run_hold_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "freeze": test_freeze();
    "reset_mid_drop": test_reset_mid_drop();
    default: found = 1'b0;
  endcase
endtask

task automatic run_bound_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "populated_bound": test_populated_bound();
    "shed_to_one": test_shed_to_one();
    default: found = 1'b0;
  endcase
endtask

task automatic run_rise_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "vid_rise": test_vid_rise();
    "vid_rise_floor": test_vid_rise_floor();
    default: found = 1'b0;
  endcase
endtask

task automatic run_state_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "not_on": test_not_on();
    default: found = 1'b0;
  endcase
endtask

task automatic run_floor_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "min_active": test_min_active();
    default: found = 1'b0;
  endcase
endtask

task automatic run_random_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "random": test_random();
    default: found = 1'b0;
  endcase
endtask

task automatic run_test(input string name);
  bit in_level;
  bit in_dwell;
  bit in_drop;
  bit in_step;
  bit in_hold;
  bit in_bound;
  bit in_state;
  bit in_rise;
  bit in_floor;
  bit in_random;
  int claims;

  fork
    run_level_test(name, in_level);
    run_dwell_test(name, in_dwell);
    run_drop_test(name, in_drop);
    run_step_test(name, in_step);
    run_hold_test(name, in_hold);
    run_bound_test(name, in_bound);
    run_state_test(name, in_state);
    run_rise_test(name, in_rise);
    run_floor_test(name, in_floor);
    run_random_test(name, in_random);
  join

  claims = in_level + in_dwell + in_drop + in_step + in_hold + in_bound + in_state + in_rise +
      in_floor + in_random;
  if (claims == 0) fail($sformatf("unknown test %s", name));
  if (claims > 1) fail($sformatf("test %s is known to %0d groups", name, claims));
endtask
