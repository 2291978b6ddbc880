// Directed and random tests of tb_dpwm

// Pulse of phase k in the cycle that starts at clock start, against its expected width
task automatic check_cycle(int phase, int start, int width, string what, int length = Period);
  int found = count_between(rise_log[phase], start + 1, start + 1 + length);
  if (width == 0) begin
    if (found != 0)
      fail($sformatf("%s: phase %0d cycle %0d has a pulse, expected none", what, phase, start));
    return;
  end
  if (found != 1 || !has_value(rise_log[phase], start + 1)) begin
    fail($sformatf(
         "%s: phase %0d cycle %0d has %0d pulses, expected one at %0d",
         what,
         phase,
         start,
         found,
         start + 1
         ));
  end
  if (width_of(phase, start + 1) != width) begin
    fail($sformatf(
         "%s: phase %0d cycle %0d width %0d, expected %0d",
         what,
         phase,
         start,
         width_of(
             phase, start + 1
         ),
         width
         ));
  end
endtask

// Clock of the first cycle that phase k drives after switching started at clock 0
function automatic int first_served(int phase, int count);
  /*verilator no_inline_task*/
  return first_start_after(0, spec_offset(count, phase));
endfunction

// Every N from 1 to 8: phase k rises at round(k * 512 / N) after the cycle start
task automatic test_interleave();
  for (int count = 1; count <= NumPhases; count++) begin
    int base;
    start_switching(count, 100 * 16 + 3 * count);
    clear_logs();
    base = 3 * Period;
    wait_clock(base + 3 * Period);
    for (int k = 0; k < NumPhases; k++) begin
      if (k < count) begin
        for (int cycle = 0; cycle < 3; cycle++) begin
          int rise = base + cycle * Period + spec_offset(count, k) + 1;
          if (!has_value(rise_log[k], rise)) begin
            fail($sformatf("N=%0d phase %0d: no rise at %0d", count, k, rise));
          end
        end
        if (count_between(rise_log[k], base, base + 3 * Period) != 3) begin
          fail($sformatf("N=%0d phase %0d: wrong number of rises", count, k));
        end
      end else if (oe_on_log[k].size() != 0) begin
        fail($sformatf("N=%0d phase %0d is inactive but was driven", count, k));
      end
    end
  end
endtask

// Average duty over 16 cycles carries all 13 bits
task automatic test_dither();
  int settings = 40;
  start_switching(NumPhases, 0);
  clear_logs();
  for (int setting = 0; setting < settings; setting++) begin
    int u;
    int levels[NumPhases];
    int change;
    int master;
    bit dither_on = setting != settings - 1;
    if (setting < 16) u = 16 * (45 + 26 * setting) + setting;
    else u = $urandom_range(16 * 45, 16 * 460);
    wait_carrier(1);
    change = clock_count;
    cfg.dither_en = dither_on;
    for (int k = 0; k < NumPhases; k++) begin
      int t = (setting < 16) ? 67 * k - 240 + setting : $urandom_range(0, 1000) - 500;
      trim[k]   = trim_t'(t);
      levels[k] = saturate_level(u, t);
    end
    strobe_duty(u);
    master = (change / Period + 1) * Period;
    wait_clock(master + 17 * Period);
    for (int k = 0; k < NumPhases; k++) begin
      int from = master + spec_offset(NumPhases, k) + 1;
      int total = 0;
      int expected = 16 * (levels[k] / 16) + (dither_on ? levels[k] % 16 : 0);
      int pulses = 0;
      foreach (rise_log[k][i]) begin
        if (rise_log[k][i] >= from && rise_log[k][i] < from + 16 * Period) begin
          total += width_of(k, rise_log[k][i]);
          pulses++;
        end
      end
      if (pulses != 16 || total != expected) begin
        fail($sformatf(
             "phase %0d v=%0d: %0d pulses, on-time %0d, expected 16 and %0d",
             k,
             levels[k],
             pulses,
             total,
             expected
             ));
      end
    end
    clear_logs();
  end
endtask

// Every dither phase near both clamp edges, every pulse checked
task automatic test_clamp_edges();
  int ton;
  int toff;
  int values [$];
  int chunks;
  if (!$value$plusargs("TON=%d", ton)) ton = int'(CfgDefault.dpwm.ton_min);
  if (!$value$plusargs("TOFF=%d", toff)) toff = int'(CfgDefault.dpwm.toff_min);
  cfg.ton_min  = count_t'(ton);
  cfg.toff_min = count_t'(toff);

  // Low edge, then high edge up to full scale
  for (int q = 0; q < Period; q++) begin
    if (q <= 1 || (q >= ton - 2 && q <= ton + 1) || q >= Period - toff - 2) begin
      for (int r = 0; r < 16; r++) values.push_back(16 * q + r);
    end
  end
  while (values.size() % NumPhases != 0) values.push_back(values[values.size()-1]);
  chunks = values.size() / NumPhases;

  start_switching(NumPhases, 0);
  clear_logs();
  for (int chunk = 0; chunk < chunks + 2; chunk++) begin
    int u;
    int trims  [NumPhases];
    int levels [NumPhases];
    int change;
    int master;
    if (chunk < chunks) begin
      u = values[chunk*NumPhases];
      for (int k = 0; k < NumPhases; k++) trims[k] = values[chunk*NumPhases+k] - u;
    end else if (chunk == chunks) begin
      u = 8100;
      trims = '{91, 200, 511, -1, -50, 0, 5, 100};
    end else begin
      u = 30;
      trims = '{-30, -31, -512, 0, 5, -5, 100, -100};
    end
    wait_carrier(1);
    change = clock_count;
    for (int k = 0; k < NumPhases; k++) begin
      trim[k]   = trim_t'(trims[k]);
      levels[k] = saturate_level(u, trims[k]);
    end
    strobe_duty(u);
    master = (change / Period + 1) * Period;
    wait_clock(master + 17 * Period);
    for (int k = 0; k < NumPhases; k++) begin
      for (int cycle = 0; cycle < 16; cycle++) begin
        int start = master + spec_offset(NumPhases, k) + cycle * Period;
        int index = (start - spec_offset(NumPhases, k)) / Period;
        check_cycle(k, start, spec_width(levels[k], index, 1'b1, ton, toff), $sformatf(
                    "v=%0d", levels[k]));
      end
    end
    clear_logs();
  end
endtask

// Random duty, trims and active counts with random guard settings
task automatic test_min_times();
  cfg.ton_min  = count_t'($urandom_range(1, 40));
  cfg.toff_min = count_t'($urandom_range(1, 60));
  start_switching($urandom_range(1, NumPhases), $urandom_range(0, 8191));
  while (clock_count < 400 * Period) begin
    int pick = $urandom_range(0, 99);
    wait_clocks($urandom_range(1, 200));
    if (pick < 50) begin
      int choice = $urandom_range(0, 9);
      strobe_duty(choice == 0 ? 0 : choice == 1 ? 8191 : $urandom_range(0, 8191));
    end else if (pick < 75) begin
      for (int k = 0; k < NumPhases; k++) trim[k] = trim_t'($urandom_range(0, 1023) - 512);
    end else if (pick < 90) begin
      active_count = phase_count_t'($urandom_range(1, NumPhases));
    end else begin
      wait_carrier(1);
      active_count = phase_count_t'($urandom_range(1, NumPhases));
    end
  end
  $display("%0d pulses and %0d gaps checked", checked_pulses, checked_gaps);
  if (checked_pulses < 1000 || checked_gaps < 1000) fail("too few pulses checked");
endtask

// Active-count changes: no skipped or doubled pulse, transition cycle of 512 + delta
task automatic test_count_change();
  int pairs[8][2] = '{'{8, 4}, '{4, 8}, '{3, 5}, '{6, 2}, '{2, 7}, '{5, 1}, '{1, 8}, '{7, 3}};
  int duties[2] = '{150 * 16, 440 * 16};
  foreach (pairs[pair]) begin
    foreach (duties[level]) begin
      int from = pairs[pair][0];
      int to = pairs[pair][1];
      int change = 4 * Period + 1;
      int window_end = 8 * Period;
      int n = duties[level] / 16;
      start_switching(from, duties[level]);
      clear_logs();
      wait_clock(change);
      active_count = phase_count_t'(to);
      wait_clock(window_end + Period);
      for (int k = 0; k < NumPhases; k++) begin
        int old_offset = spec_offset(from, k);
        int new_offset = spec_offset(to, k);
        string what = $sformatf("%0d to %0d, n=%0d, phase %0d", from, to, n, k);
        if (k < from && k < to) begin
          int starts[$];
          int lengths[$];
          int delta = new_offset - old_offset;
          int shift_start = first_start_after(change, old_offset);
          if (delta >= Period / 2) delta -= Period;
          if (delta < -Period / 2) delta += Period;
          for (int start = 3 * Period + old_offset; start < shift_start; start += Period) begin
            starts.push_back(start);
            lengths.push_back(Period);
          end
          starts.push_back(shift_start);
          lengths.push_back(Period + delta);
          for (int start = shift_start + Period + delta; start < window_end; start += Period) begin
            starts.push_back(start);
            lengths.push_back(Period);
          end
          if (count_between(rise_log[k], 3 * Period, window_end + 1) != starts.size()) begin
            fail($sformatf(
                 "%s: %0d rises, expected %0d",
                 what,
                 count_between(
                     rise_log[k], 3 * Period, window_end + 1
                 ),
                 starts.size()
                 ));
          end
          foreach (starts[i]) begin
            check_cycle(k, starts[i], spec_width(
                        16 * n, 0, 1'b1, int'(cfg.ton_min), int'(cfg.toff_min), lengths[i]), what,
                        lengths[i]);
          end
        end else if (k < from) begin
          int leave = first_start_after(change, old_offset);
          if (count_between(rise_log[k], leave, window_end + Period) != 0) begin
            fail($sformatf("%s: pulse after leaving", what));
          end
          check_cycle(k, leave - Period, n, what);
          if (oe_off_log[k].size() != 1 || oe_off_log[k][0] != leave + 1) begin
            fail($sformatf("%s: not tri-stated at %0d", what, leave + 1));
          end
        end else if (k < to) begin
          int joined = first_start_after(change, new_offset);
          if (oe_on_log[k].size() != 1 || oe_on_log[k][0] != joined + 1) begin
            fail($sformatf("%s: not driven first at %0d", what, joined + 1));
          end
          for (int start = joined; start < window_end; start += Period)
          check_cycle(k, start, n, what);
        end else if (oe_on_log[k].size() != 0) begin
          fail($sformatf("%s: inactive phase driven", what));
        end
      end
    end
  end
endtask

// Last rise of phase k at or before clock, from the logs
function automatic int rise_before(int phase, int clock);
  int rise = -1;
  foreach (rise_log[phase][i]) if (rise_log[phase][i] <= clock) rise = rise_log[phase][i];
  return rise;
endfunction

// Fault in clock at: high pins fall at the later of now and ton_min, then low or tri-state
task automatic raise_fault(int at, bit hold, string what);
  int ends[NumPhases];
  bit was_high[NumPhases];
  bit was_driven[NumPhases];
  int last_end = at + 1;
  wait_clock(at);
  fault = 1'b1;
  hold_low = hold;
  for (int k = 0; k < NumPhases; k++) begin
    was_high[k] = pwm[k];
    was_driven[k] = pwm_oe[k];
    ends[k] = at + 1;
    if (was_high[k]) begin
      int rise = rise_before(k, at);
      if (rise + int'(cfg.ton_min) > ends[k]) ends[k] = rise + int'(cfg.ton_min);
    end
    if (ends[k] > last_end) last_end = ends[k];
  end
  wait_clock(last_end + 2);
  for (int k = 0; k < NumPhases; k++) begin
    if (was_high[k] && !has_value(fall_log[k], ends[k])) begin
      fail($sformatf("%s: phase %0d did not fall at %0d", what, k, ends[k]));
    end
    if (was_driven[k] && !hold && !has_value(oe_off_log[k], ends[k])) begin
      fail($sformatf("%s: phase %0d not tri-stated at %0d", what, k, ends[k]));
    end
    if (hold && !pwm_oe[k] && k < int'(cfg.populated)) begin
      fail($sformatf("%s: phase %0d not held low", what, k));
    end
    if (!hold && pwm_oe[k]) fail($sformatf("%s: phase %0d still driven", what, k));
  end
endtask

task automatic check_resume(int from, int count, string what);
  for (int k = 0; k < count; k++) begin
    int start = first_start_after(from, spec_offset(count, k));
    wait_clock(start + 2);
    if (count_between(
            rise_log[k], from, start + 1
        ) != 0 || !has_value(
            rise_log[k], start + 1
        )) begin
      fail($sformatf("%s: phase %0d did not resume at %0d", what, k, start + 1));
    end
  end
endtask

task automatic test_fault();
  int rise;
  int release_at;

  // Fault after 3 clocks of a pulse: the pulse still lasts ton_min
  start_switching(NumPhases, 100 * 16);
  clear_logs();
  wait_clock(3 * Period + 1);
  rise = 3 * Period + 1;
  raise_fault(rise + 2, 1'b0, "short");
  if (width_of(0, rise) != int'(cfg.ton_min)) fail("short: phase 0 pulse not ton_min");
  wait_clocks(600);
  release_at = clock_count;
  fault = 1'b0;
  check_resume(release_at, NumPhases, "short release");

  // Fault late in a pulse: falls in the next clock
  start_switching(NumPhases, 100 * 16);
  clear_logs();
  rise = 3 * Period + 1;
  raise_fault(rise + 19, 1'b0, "long");
  if (width_of(0, rise) != 20) fail("long: phase 0 pulse not cut at 20");

  // Held low, then released to tri-state, then cleared through a stop
  start_switching(6, 100 * 16);
  clear_logs();
  rise = 3 * Period + spec_offset(6, 2) + 1;
  raise_fault(rise + 3, 1'b1, "hold");
  wait_clocks(200);
  hold_low   = 1'b0;
  release_at = clock_count;
  wait_clocks(2);
  if (pwm_oe != '0) fail("hold: phases not tri-stated after hold_low fell");
  wait_clocks(100);
  fault = 1'b0;
  switching = 1'b0;
  wait_clocks(50);
  switching  = 1'b1;
  release_at = clock_count;
  check_resume(release_at, 6, "hold restart");

  // Fault in the clock before every rise of one master cycle
  start_switching(NumPhases, 100 * 16);
  clear_logs();
  wait_clock(3 * Period);
  fault = 1'b1;
  wait_clock(4 * Period + 8);
  if (count_between(rise_log[0], 3 * Period, 4 * Period + 8) != 0) fail("rise during fault");
  fault = 1'b0;
endtask

task automatic test_fast_modes();
  int master;
  int start;
  int exit_at;

  // STEP from four phases with the count raised to all eight, short enough to cut pulses
  cfg.populated = phase_count_t'(NumPhases);
  start_switching(4, 100 * 16);
  clear_logs();
  master = 3 * Period;
  start  = master + 10;
  wait_clock(start);
  mode = MODE_STEP;
  active_count = phase_count_t'(NumPhases);
  wait_clock(start + 1);
  if (pwm != '1 || pwm_oe != '1) fail("STEP: not every populated phase high in the next clock");
  exit_at = start + 3;
  wait_clock(exit_at);
  mode = MODE_LINEAR;
  wait_clock(exit_at + 1);
  // Phase 7 is inside its on-window at its new offset of 448
  if (pwm != 8'b1000_0001 || pwm_oe != '1) begin
    fail($sformatf("STEP exit: pins %b, expected phases 0 and 7 high", pwm));
  end
  wait_clock(master + Period + 2 * Period);
  if (!has_value(rise_log[4], master + 256 + 1)) fail("STEP exit: phase 4 not at its new slot");
  if (!has_value(rise_log[7], master + 448 + 1)) fail("STEP exit: phase 7 not at its new slot");
  check_cycle(1, master + 128, 100, "STEP exit shift_start", 448);
  if (!has_value(rise_log[1], master + 128 + 448 + 1)) fail("STEP exit: phase 1 shift_start");
  if (width_of(1, start + 1) != 3) fail("STEP exit: phase 1 pulse not cut at once");

  // The same with the count raised five clocks into STEP
  start_switching(4, 100 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 10);
  mode = MODE_STEP;
  wait_clock(master + 15);
  active_count = phase_count_t'(NumPhases);
  wait_clock(master + 20);
  mode = MODE_LINEAR;
  wait_clock(master + 21);
  if (pwm != 8'b1000_0001 || pwm_oe != '1) begin
    fail($sformatf("late count: pins %b at STEP exit, expected phases 0 and 7 high", pwm));
  end
  wait_clock(master + 3 * Period);
  for (int k = 4; k < NumPhases; k++) begin
    check_cycle(k, master + Period + spec_offset(NumPhases, k), 100, "late count");
  end

  // STEP ending just before a cycle start: the rise waits for toff_min
  start_switching(NumPhases, 100 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 50);
  mode = MODE_STEP;
  wait_clock(master + 61);
  mode = MODE_LINEAR;
  wait_clock(master + 200);
  if (!has_value(fall_log[1], master + 62)) fail("STEP exit: phase 1 did not fall at once");
  if (!has_value(rise_log[1], master + 62 + int'(cfg.toff_min))) begin
    fail("STEP exit: phase 1 rise not delayed to toff_min");
  end
  if (width_of(0, master + 1) != 100) fail("STEP exit: phase 0 left its on-window");

  // RELEASE holds driven phases low and leaves tri-stated ones alone
  start_switching(6, 100 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 30);
  mode = MODE_RELEASE;
  wait_clock(master + 31);
  if (pwm != '0 || pwm_oe != 8'b0011_1111) fail("RELEASE: pins not low");
  wait_clock(master + 60);
  mode = MODE_LINEAR;
  wait_clock(master + 200);
  if (!has_value(rise_log[0], master + 61) || width_of(0, master + 61) != 40) begin
    fail("RELEASE exit: phase 0 did not resume its on-window");
  end

  // RELEASE shorter than toff_min
  start_switching(6, 100 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 30);
  mode = MODE_RELEASE;
  wait_clock(master + 35);
  mode = MODE_LINEAR;
  wait_clock(master + 200);
  if (!has_value(rise_log[0], master + 31 + int'(cfg.toff_min))) begin
    fail("RELEASE exit: phase 0 rise not delayed to toff_min");
  end

  // STEP under fault and while stopped, then STEP straight into RELEASE
  start_switching(NumPhases, 100 * 16);
  clear_logs();
  wait_clock(3 * Period + 200);
  fault = 1'b1;
  mode  = MODE_STEP;
  wait_clocks(40);
  if (pwm != '0) fail("STEP under fault drove a pin high");
  mode = MODE_LINEAR;
  fault = 1'b0;
  switching = 1'b0;
  wait_clocks(20);
  mode = MODE_STEP;
  wait_clocks(20);
  if (pwm_oe != '0) fail("STEP while stopped drove a pin");
  mode = MODE_LINEAR;
  switching = 1'b1;
  wait_clocks(3 * Period);
  mode = MODE_STEP;
  wait_clocks(25);
  mode = MODE_RELEASE;
  wait_clocks(1);
  if (pwm != '0 || pwm_oe != '1) fail("STEP to RELEASE: pins not low");
  wait_clocks(80);
  mode = MODE_LINEAR;
  wait_clocks(3 * Period);
endtask

// STEP over a late LINEAR pulse, and STEP pulses that fall without the on-time guard
task automatic test_step_guard();
  int ton;
  int toff;
  int width;
  int master;
  int next;
  int rise;

  ton = 100;
  toff = 60;
  width = ton;

  // u = 100 gives 6 counts, clamped up to ton_min
  cfg.populated = phase_count_t'(1);
  cfg.ton_min = count_t'(ton);
  cfg.toff_min = count_t'(toff);
  cfg.dither_en = 1'b0;
  start_switching(1, 100);
  clear_logs();
  master = 3 * Period;
  next = master + Period;

  // STEP A raises the low pin outside its window, which falls at once after STEP
  wait_clock(master + 481);
  mode = MODE_STEP;
  wait_clock(master + 489);
  mode = MODE_LINEAR;

  // STEP B crosses the late LINEAR pulse inside its window
  rise = master + 490 + toff;
  wait_clock(next + 65);
  mode = MODE_STEP;
  wait_clock(next + 73);
  mode = MODE_LINEAR;
  wait_clock(next + 2 * Period);
  if (!has_value(rise_log[0], master + 482) || width_of(0, master + 482) != 8) begin
    fail("STEP A: pulse not raised for exactly the 8 STEP clocks");
  end
  if (!has_value(rise_log[0], rise)) fail("STEP A exit: rise not delayed to toff_min");
  if (width_of(0, rise) != ton) begin
    fail($sformatf("STEP B: LINEAR pulse width %0d, expected ton_min %0d", width_of(0, rise), ton));
  end
  check_cycle(0, next + Period, width, "after STEP B");

  // STEP raises the pin while it waits for toff_min, and the pulse ends with the window
  start_switching(1, 100);
  clear_logs();
  wait_clock(master + 481);
  mode = MODE_STEP;
  wait_clock(master + 489);
  mode = MODE_LINEAR;
  wait_clock(next + 20);
  mode = MODE_STEP;
  wait_clock(next + 28);
  mode = MODE_LINEAR;
  wait_clock(next + 2 * Period);
  if (count_between(rise_log[0], next + 1, next + Period) != 1 ||
      !has_value(rise_log[0], next + 21)) begin
    fail("STEP in the off-time wait: pulse not raised by STEP");
  end
  if (width_of(0, next + 21) != width - 20) begin
    fail($sformatf("STEP in the off-time wait: width %0d, expected %0d", width_of(0, next + 21),
                   width - 20));
  end
  check_cycle(0, next + Period, width, "after STEP in the off-time wait");
endtask

// A LINEAR pulse that a STEP crosses keeps its on-time guard from its rise
task automatic test_step_guard_example();
  int master;
  int late_rise;

  for (int exit_case = 0; exit_case < 2; exit_case++) begin
    start_switching(NumPhases, 100 * 16);
    cfg.ton_min  = count_t'(100);
    cfg.toff_min = count_t'(40);
    clear_logs();
    master = 3 * Period;

    // STEP ending just before the cycle start of phase 1 delays its rise to p = 38
    wait_clock(master + 50);
    mode = MODE_STEP;
    wait_clock(master + 61);
    mode = MODE_LINEAR;
    late_rise = master + 62 + 40;

    // Second STEP inside the window, or past it but before ton_min
    if (exit_case == 0) begin
      wait_clock(master + 120);
      mode = MODE_STEP;
      wait_clock(master + 130);
    end else begin
      wait_clock(master + 160);
      mode = MODE_STEP;
      wait_clock(master + 170);
    end
    mode = MODE_LINEAR;
    wait_clock(master + 400);

    if (!has_value(rise_log[1], late_rise))
      fail($sformatf("step guard case %0d: phase 1 did not rise at %0d", exit_case, late_rise));
    if (width_of(1, late_rise) != 100) begin
      fail($sformatf("step guard case %0d: phase 1 pulse %0d clocks, expected 100", exit_case,
                     width_of(1, late_rise)));
    end
  end
endtask

// On-time credit: a RELEASE over the windows of phases 2 to 5 at n = 50
task automatic test_credit_example();
  int master;
  int release_end;
  int widths[2][4][NumPhases];

  // From the first cycle sampled seven LINEAR clocks after the RELEASE, at ton_min 8 and 30
  for (int setting = 0; setting < 2; setting++) begin
    for (int k = 0; k < NumPhases; k++) begin
      bit lost = k >= 2 && k <= 5;
      widths[setting][0][k] = lost ? 75 : (setting == 0 ? 25 : 30);
      widths[setting][1][k] = (setting == 0 || lost) ? 50 : 45;
      widths[setting][2][k] = 50;
      widths[setting][3][k] = 50;
    end
  end

  for (int setting = 0; setting < 2; setting++) begin
    start_switching(NumPhases, 50 * 16);
    if (setting == 1) cfg.ton_min = count_t'(30);
    clear_logs();
    master = 3 * Period;
    wait_clock(master + 120);
    mode = MODE_RELEASE;
    release_end = master + 380;
    wait_clock(release_end);
    mode = MODE_LINEAR;
    wait_clock(master + 6 * Period);

    for (int k = 0; k < NumPhases; k++) begin
      int first = master + spec_offset(NumPhases, k);
      while (first - Lead < release_end + 7) first += Period;
      for (int cycle = 0; cycle < 4; cycle++) begin
        check_cycle(k, first + cycle * Period, widths[setting][cycle][k],
                    $sformatf("credit ton_min %0d cycle %0d", int'(cfg.ton_min), cycle));
      end
    end
  end
  $display("credit: %0d repaid cycles, %0d removals", model.repaid, model.removals);
endtask

task automatic test_switching();
  int on_at;
  int off_at;
  int rise;

  // Start: each phase from its own next cycle start
  apply_reset();
  clear_logs();
  wait_clock(5);
  strobe_duty(100 * 16);
  on_at = 1000;
  wait_clock(on_at);
  switching = 1'b1;
  wait_clock(on_at + 2 * Period);
  for (int k = 0; k < NumPhases; k++) begin
    int start = first_start_after(on_at, spec_offset(NumPhases, k));
    if (oe_on_log[k].size() != 1 || oe_on_log[k][0] != start + 1) begin
      fail($sformatf("start: phase %0d not driven first at %0d", k, start + 1));
    end
    check_cycle(k, start, 100, "start");
  end

  // Stop 2 clocks into a pulse: it lasts ton_min, then every phase is tri-stated
  rise = (clock_count / Period + 1) * Period + 1;
  wait_clock(rise + 1);
  switching = 1'b0;
  off_at = clock_count;
  wait_clock(off_at + 20);
  if (width_of(0, rise) != int'(cfg.ton_min)) fail("stop: pulse shorter than ton_min");
  for (int k = 1; k < NumPhases; k++) begin
    if (!has_value(oe_off_log[k], off_at + 1)) fail($sformatf("stop: phase %0d not released", k));
  end
  if (pwm_oe != '0) fail("stop: a phase is still driven");

  // Restart with a new duty in the same clock: first cycles use it
  wait_clocks(300);
  clear_logs();
  on_at = clock_count;
  switching = 1'b1;
  strobe_duty(200 * 16);
  wait_clock(on_at + 2 * Period);
  for (int k = 0; k < NumPhases; k++) begin
    int start = first_start_after(on_at, spec_offset(NumPhases, k));
    check_cycle(k, start, 200, "restart");
  end

  // Off for two clocks
  clear_logs();
  wait_clocks(37);
  switching = 1'b0;
  wait_clocks(2);
  switching = 1'b1;
  on_at = clock_count;
  wait_clock(on_at + 2 * Period);
  for (int k = 0; k < NumPhases; k++) begin
    int start = first_start_after(on_at, spec_offset(NumPhases, k));
    if (count_between(rise_log[k], on_at, start + 1) != 0) fail("toggle: early rise");
    check_cycle(k, start, 200, "toggle");
  end
endtask

task automatic test_reset();
  int value = 123 * 16 + 5;

  // Reset in the middle of a pulse releases every pin at once
  start_switching(NumPhases, 100 * 16);
  wait_clock(3 * Period + 20);
  @(posedge clk);
  #0.3;
  if (pwm[0] !== 1'b1) fail("reset: phase 0 not high before reset");
  rst_n = 1'b0;
  #0.1;
  if (pwm !== '0 || pwm_oe !== '0 || phase_start !== '0) fail("reset: pins not released at once");
  repeat (3) begin
    @(negedge clk);
    if (pwm !== '0 || pwm_oe !== '0) fail("reset: pins driven during reset");
  end

  // Duty strobe and switching in the first clock after reset
  clear_logs();
  rst_n = 1'b1;
  duty_valid = 1'b1;
  duty = duty_t'(value);
  @(negedge clk);
  duty_valid = 1'b0;
  wait_clock(3 * Period);
  for (int k = 0; k < NumPhases; k++) begin
    // The dither count also moved at cycle starts before switching began
    int first = first_served(k, NumPhases);
    int index = (first - spec_offset(NumPhases, k)) / Period;
    check_cycle(k, first, spec_width(value, index, 1'b1, int'(cfg.ton_min), int'(cfg.toff_min)),
                "first cycle after reset");
    check_cycle(k, first + Period, spec_width(
                value, index + 1, 1'b1, int'(cfg.ton_min), int'(cfg.toff_min)),
                "second cycle after reset");
  end
endtask

// Everything at random against the model
task automatic test_random();
  int length;
  if (!$value$plusargs("CLOCKS=%d", length)) length = 500_000;
  while (clocks_run < length) begin
    int pick;
    if (clock_count == 0 || $urandom_range(0, 199) == 0) begin
      rst_n = 1'b0;
      set_idle_inputs();
      cfg.ton_min   = count_t'($urandom_range(0, 30));
      cfg.toff_min  = count_t'($urandom_range(0, 40));
      cfg.populated = phase_count_t'($urandom_range(1, NumPhases));
      cfg.dither_en = $urandom_range(0, 3) != 0;
      apply_reset();
      active_count = phase_count_t'($urandom_range(0, int'(cfg.populated)));
      switching = 1'b1;
      strobe_duty($urandom_range(0, 8191));
    end
    wait_clocks($urandom_range(1, 600));
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      strobe_duty($urandom_range(0, 8191));
    end else if (pick < 40) begin
      for (int k = 0; k < NumPhases; k++) trim[k] = trim_t'($urandom_range(0, 1023) - 512);
    end else if (pick < 52) begin
      active_count = phase_count_t'($urandom_range(0, int'(cfg.populated)));
    end else if (pick < 62) begin
      mode = MODE_STEP;
      if ($urandom_range(0, 3) != 0) active_count = cfg.populated;
      wait_clocks($urandom_range(1, 60));
      if ($urandom_range(0, 3) == 0) begin
        mode = MODE_RELEASE;
        wait_clocks($urandom_range(1, 200));
      end
      mode = MODE_LINEAR;
    end else if (pick < 70) begin
      mode = MODE_RELEASE;
      wait_clocks($urandom_range(1, 300));
      mode = MODE_LINEAR;
    end else if (pick < 76) begin
      fault = 1'b1;
      hold_low = $urandom_range(0, 1);
      wait_clocks($urandom_range(1, 300));
      hold_low = 1'b0;
      wait_clocks($urandom_range(1, 300));
      if ($urandom_range(0, 1)) switching = 1'b0;
      fault = 1'b0;
      wait_clocks($urandom_range(1, 100));
      switching = 1'b1;
    end else if (pick < 82) begin
      switching = 1'b0;
      wait_clocks($urandom_range(1, 1000));
      switching = 1'b1;
    end else if (pick < 86) begin
      strobe_duty($urandom_range(0, 8191));
      strobe_duty($urandom_range(0, 8191));
    end
  end
  $display("%0d pulses and %0d gaps checked", checked_pulses, checked_gaps);
  if (checked_pulses < 1000) fail("too few pulses checked");
endtask

// Ripple canceller

// The worked example of the specification, whose mean is 541.625
int example_pattern[8] = '{540, 552, 561, 548, 536, 528, 532, 536};
int example_corrected = 542;
int ripple_seen[$];
int ripple_slot_of[$];

// Strobe u at clock 8 of a slot, at the next such clock, and read u' from the duty register
task automatic strobe_slot(int slot, int value, int position = 8);
  wait_carrier(slot * SlotClocks + position);
  strobe_duty(value);
  ripple_seen.push_back(int'(dut.duty_q));
  ripple_slot_of.push_back(slot);
endtask

function automatic int last_seen();
  return ripple_seen[ripple_seen.size()-1];
endfunction

// A pattern in consecutive slots, from slot first, for a number of strobes
task automatic play_pattern(int pattern[8], int first, int strobes);
  for (int index = 0; index < strobes; index++) begin
    int slot = (first + index) % 8;
    strobe_slot(slot, pattern[slot]);
  end
endtask

// Every u' of the last count strobes against one value
task automatic check_flat(int count, int expected, string what);
  for (int index = ripple_seen.size() - count; index < ripple_seen.size(); index++) begin
    if (ripple_seen[index] != expected) begin
      fail($sformatf("%s: u' %0d in slot %0d, expected %0d", what, ripple_seen[index],
                     ripple_slot_of[index], expected));
    end
  end
endtask

function automatic int flat_pattern(int value, output int pattern[8]);
  /*verilator no_inline_task*/
  foreach (pattern[slot]) pattern[slot] = value;
  return value;
endfunction

// Reset, then switching at N with nothing strobed yet
task automatic start_canceller(int count);
  apply_reset();
  active_count = phase_count_t'(count);
  switching = 1'b1;
  ripple_seen.delete();
  ripple_slot_of.delete();
endtask

// The example settles to 542 in every slot whichever slot the reseed fell in
task automatic test_ripple_example();
  for (int seed_slot = 0; seed_slot < 8; seed_slot++) begin
    start_canceller(3);
    strobe_slot(seed_slot, example_pattern[seed_slot]);
    if (last_seen() != example_pattern[seed_slot]) fail("example: reseed strobe not uncorrected");
    play_pattern(example_pattern, seed_slot + 1, 8 * 130);
    play_pattern(example_pattern, seed_slot + 1, 16);
    check_flat(16, example_corrected, $sformatf("example from slot %0d", seed_slot));
  end
endtask

// A reseed leaves flat estimates, so a constant u then passes exactly
task automatic check_reseeded(int first, string what);
  int flat[8];
  int value = flat_pattern(600, flat);
  play_pattern(flat, first, 16);
  check_flat(16, value, what);
endtask

task automatic learn_example(int first, int cycles = 60);
  play_pattern(example_pattern, first, 8 * cycles);
  if (last_seen() == example_pattern[(first + 8 * cycles - 1) % 8]) begin
    fail("pattern not learnt, the last strobe went out uncorrected");
  end
endtask

task automatic test_ripple_reseed();
  // Engagement: a strobe while stopped passes, the first one switching reseeds
  apply_reset();
  active_count = phase_count_t'(3);
  ripple_seen.delete();
  ripple_slot_of.delete();
  strobe_slot(0, 777);
  if (last_seen() != 777) fail("not engaged: u' differs from u");
  switching = 1'b1;
  strobe_slot(1, example_pattern[1]);
  if (last_seen() != example_pattern[1]) fail("engagement: reseed strobe corrected");
  learn_example(2);

  // Count change between strobes
  wait_clocks(20);
  active_count = phase_count_t'(5);
  check_reseeded(ripple_slot_of[ripple_slot_of.size()-1] + 1, "3 to 5");

  // Changed and changed back between strobes
  learn_example(ripple_slot_of[ripple_slot_of.size()-1] + 1);
  wait_clocks(10);
  active_count = phase_count_t'(6);
  wait_clocks(3);
  active_count = phase_count_t'(5);
  check_reseeded(ripple_slot_of[ripple_slot_of.size()-1] + 1, "5 to 6 and back");

  // Out through the bypassed count and back
  learn_example(ripple_slot_of[ripple_slot_of.size()-1] + 1);
  wait_clocks(30);
  active_count = phase_count_t'(1);
  wait_clocks(1);
  active_count = phase_count_t'(5);
  check_reseeded(ripple_slot_of[ripple_slot_of.size()-1] + 1, "5 to 1 and back");

  // Count change in the strobe clock itself
  active_count = phase_count_t'(7);
  learn_example(ripple_slot_of[ripple_slot_of.size()-1] + 1);
  begin
    int slot = (ripple_slot_of[ripple_slot_of.size()-1] + 1) % 8;
    wait_carrier(slot * SlotClocks + 8);
    active_count = phase_count_t'(3);
    strobe_duty(600);
    if (int'(dut.duty_q) != 600) fail("count change in the strobe clock: not a reseed");
    ripple_slot_of.push_back(slot);
    ripple_seen.push_back(int'(dut.duty_q));
    check_reseeded(slot + 1, "7 to 3 in the strobe clock");
  end
endtask

// A stop restarts the estimates from the present u
task automatic test_ripple_stop();
  int slot;
  start_canceller(6);
  learn_example(0);
  wait_clocks(40);
  switching = 1'b0;
  wait_clocks(200);
  strobe_duty(4321);
  if (int'(dut.duty_q) != 4321) fail("stopped: u' differs from u");
  wait_clocks(150);
  switching = 1'b1;
  slot = (clock_count % Period) / SlotClocks;
  check_reseeded(slot + 2, "stop and restart");

  // Restart with a strobe in the same clock
  learn_example(ripple_slot_of[ripple_slot_of.size()-1] + 1);
  switching = 1'b0;
  wait_clocks(300);
  slot = ((clock_count % Period) / SlotClocks + 1) % 8;
  wait_carrier(slot * SlotClocks + 30);
  switching = 1'b1;
  strobe_duty(600);
  if (int'(dut.duty_q) != 600) fail("restart strobe: not a reseed");
  check_reseeded(slot + 1, "restart with a strobe");
endtask

// Estimates learn in STEP and RELEASE as in LINEAR
task automatic test_ripple_freeze();
  int flat[8];
  int first;
  // The u' of a flat 700 from slot 1 in STEP then RELEASE, and of the example in LINEAR after
  // them, worked from the settled estimates by the estimate update at 1/4
  int fast_expected[16] = '{690, 685, 703, 719, 732, 734, 735, 736,
                            692, 689, 702, 715, 724, 725, 726, 727};
  int after_expected[8] = '{546, 548, 540, 533, 527, 527, 526, 526};
  start_canceller(3);
  strobe_slot(0, example_pattern[0]);
  play_pattern(example_pattern, 1, 8 * 130);
  play_pattern(example_pattern, 1, 8);
  check_flat(8, example_corrected, "settled");

  // STEP and RELEASE: corrected by the settled estimates, and every strobe moves its slot
  void'(flat_pattern(700, flat));
  mode = MODE_STEP;
  play_pattern(flat, 1, 8);
  mode = MODE_RELEASE;
  play_pattern(flat, 1, 8);
  for (int index = 0; index < 16; index++) begin
    int seen = ripple_seen[ripple_seen.size() - 16 + index];
    if (seen != fast_expected[index]) begin
      fail($sformatf("fast modes: u' %0d in slot %0d, expected %0d", seen, (index + 1) % 8,
                     fast_expected[index]));
    end
  end
  mode = MODE_LINEAR;
  play_pattern(example_pattern, 1, 8);
  for (int index = 0; index < 8; index++) begin
    int seen = ripple_seen[ripple_seen.size() - 8 + index];
    if (seen != after_expected[index]) begin
      fail($sformatf("after the fast modes: u' %0d in slot %0d, expected %0d", seen,
                     (index + 1) % 8, after_expected[index]));
    end
  end

  // LINEAR right after a fast mode learns the flat u
  mode = MODE_STEP;
  wait_clocks(30);
  mode = MODE_LINEAR;
  play_pattern(flat, 1, 8 * 130);
  play_pattern(flat, 1, 8);
  check_flat(8, 700, "learnt in LINEAR");
endtask

// Strobes out of their slot go out uncorrected once and update their own slot
task automatic test_ripple_slot();
  int first;
  start_canceller(5);
  strobe_slot(0, example_pattern[0]);
  play_pattern(example_pattern, 1, 8 * 130 - 1);
  play_pattern(example_pattern, 0, 8);
  check_flat(8, example_corrected, "settled");

  // Missing strobe in slot 3, slot 4 raised by 160 so its update shows a cycle later
  play_pattern(example_pattern, 0, 3);
  strobe_slot(4, example_pattern[4] + 160);
  if (last_seen() != example_pattern[4] + 160) fail("missing strobe: slot 4 corrected");
  play_pattern(example_pattern, 5, 3);
  // The mean rose by 5, so the other slots give 547
  check_flat(3, example_corrected + 5, "after a missing strobe");
  play_pattern(example_pattern, 0, 5);
  // E_4 gained 10240 (40 LSB), so slot 4 is 29.375 over the new mean of 546.625
  if (last_seen() != example_pattern[4] - 29) begin
    fail($sformatf("missing strobe: slot 4 then gave %0d, expected %0d", last_seen(),
                   example_pattern[4] - 29));
  end
  play_pattern(example_pattern, 5, 8 * 80 + 3);
  play_pattern(example_pattern, 0, 8);
  check_flat(8, example_corrected, "settled again");

  // Late strobe: the one of slot 2 comes 70 clocks late, in slot 3
  play_pattern(example_pattern, 0, 2);
  strobe_slot(3, example_pattern[3], 14);
  if (last_seen() != example_pattern[3]) fail("late strobe corrected");
  strobe_slot(4, example_pattern[4], 14);
  if (last_seen() != example_corrected) fail("strobe after a late one not corrected");

  // Late in their slots, then early after a missing one
  strobe_slot(5, example_pattern[5], 63);
  strobe_slot(6, example_pattern[6], 63);
  strobe_slot(7, example_pattern[7], 63);
  check_flat(3, example_corrected, "late in the slot");
  strobe_slot(1, example_pattern[1], 0);
  if (last_seen() != example_pattern[1]) fail("strobe after a missing one corrected");
  strobe_slot(2, example_pattern[2], 0);
  strobe_slot(3, example_pattern[3], 0);
  check_flat(2, example_corrected, "early in the slot");
endtask

// c clamps at -1024 and 1023, and u' saturates at 0 and 8191
task automatic test_ripple_saturation();
  int high_low[8] = '{0, 8191, 8191, 8191, 8191, 8191, 8191, 8191};
  int low_high[8] = '{8191, 0, 0, 0, 0, 0, 0, 0};
  start_canceller(7);
  strobe_slot(0, 0);
  play_pattern(high_low, 1, 8 * 100);
  play_pattern(high_low, 1, 8);
  for (int index = ripple_seen.size() - 8; index < ripple_seen.size(); index++) begin
    int expected = ripple_slot_of[index] == 0 ? 1024 : 8191 - 1023;
    if (ripple_seen[index] != expected) begin
      fail($sformatf("clamp: u' %0d in slot %0d, expected %0d", ripple_seen[index],
                     ripple_slot_of[index], expected));
    end
  end

  // Saturation at 0 and 8191
  mode = MODE_RELEASE;
  strobe_slot(1, 100);
  if (last_seen() != 0) fail("u' not saturated at 0");
  strobe_slot(2, 1023);
  if (last_seen() != 0) fail("u' of 1023 - 1023 not 0");
  for (int slot = 3; slot < 8; slot++) begin
    strobe_slot(slot, 8191);
    if (last_seen() != 8191 - 1023) fail("u' of 8191 - 1023 wrong");
  end
  strobe_slot(0, 8100);
  if (last_seen() != 8191) fail("u' not saturated at 8191");
  mode = MODE_LINEAR;

  // The opposite pattern, with a reseed from a count change
  active_count = phase_count_t'(6);
  strobe_slot(1, 0);
  play_pattern(low_high, 2, 8 * 100);
  play_pattern(low_high, 2, 8);
  for (int index = ripple_seen.size() - 8; index < ripple_seen.size(); index++) begin
    int expected = ripple_slot_of[index] == 0 ? 8191 - 1023 : 1024;
    if (ripple_seen[index] != expected) begin
      fail($sformatf("clamp: u' %0d in slot %0d, expected %0d", ripple_seen[index],
                     ripple_slot_of[index], expected));
    end
  end
  strobe_slot(2, 8191 - 800);
  if (last_seen() != 8191) mismatch("u' from c = -1024", last_seen(), 8191);
endtask

// One phase sees u exactly, and two, four and eight phases learn the example like three
task automatic test_ripple_bypass();
  int counts[3] = '{2, 4, 8};
  start_canceller(1);
  for (int strobe = 0; strobe < 8 * 40; strobe++) begin
    int slot = strobe % 8;
    int value = 20 * example_pattern[slot] - 8000 + $urandom_range(0, 200);
    strobe_slot(slot, value);
    if (last_seen() != value) begin
      fail($sformatf("N=1: u' %0d, expected u %0d", last_seen(), value));
    end
  end

  foreach (counts[index]) begin
    start_canceller(counts[index]);
    strobe_slot(5, example_pattern[5]);
    if (last_seen() != example_pattern[5]) begin
      fail($sformatf("N=%0d: reseed strobe not uncorrected", counts[index]));
    end
    play_pattern(example_pattern, 6, 8 * 130);
    play_pattern(example_pattern, 6, 16);
    check_flat(16, example_corrected, $sformatf("example at N=%0d", counts[index]));
  end
endtask

// From flat estimates of 600, a strobe of 760 raises its slot by 10 LSB at 1/16 or by 40 at 1/4, so
// the mean rises by 1.25 or 5 and that slot then stands 8.75 or 35 over it. At four phases in
// LINEAR the duty register holds the pair average of these.
task automatic check_raised(int count, int slot, fast_mode_e raise_mode, string what);
  int flat[8];
  bit paired = count == 4 && raise_mode == MODE_LINEAR;
  int others = count == 8 ? 601 : 605;
  int raised = count == 8 ? 591 : 565;
  void'(flat_pattern(600, flat));

  mode = raise_mode;
  strobe_slot(slot, 760);
  mode = MODE_LINEAR;
  if (last_seen() != (paired ? (760 + 600 + 1) >> 1 : 760)) begin
    fail($sformatf("%s: raised strobe gave %0d", what, last_seen()));
  end

  play_pattern(flat, slot + 1, 7);
  if (paired) begin
    if (ripple_seen[ripple_seen.size()-7] != (others + 760 + 1) >> 1) begin
      mismatch($sformatf("%s, first strobe after the raised one", what),
               ripple_seen[ripple_seen.size()-7], (others + 760 + 1) >> 1);
    end
    check_flat(6, others, $sformatf("%s, other slots", what));
  end else begin
    check_flat(7, others, $sformatf("%s, other slots", what));
  end

  strobe_slot(slot, 600);
  check_flat(1, paired ? (raised + others + 1) >> 1 : raised,
             $sformatf("%s, raised slot", what));
endtask

// Reset at N, reseed in slot 0 and settle on a flat 600 up to slot 2
task automatic settle_flat(int count);
  int flat[8];
  void'(flat_pattern(600, flat));
  start_canceller(count);
  strobe_slot(0, 600);
  play_pattern(flat, 1, 8 * 3 - 1);
  play_pattern(flat, 0, 3);
endtask

// One raised strobe moves its slot by 1/16 at eight phases and by 1/4 below
task automatic test_ripple_rate();
  int counts[7] = '{8, 7, 6, 5, 4, 3, 2};
  foreach (counts[index]) begin
    settle_flat(counts[index]);
    check_raised(counts[index], 3, MODE_LINEAR, $sformatf("rate at N=%0d", counts[index]));
  end
endtask

// Strobes in STEP and RELEASE learn at the rate of the count as well
task automatic test_ripple_rate_fast();
  int counts[3] = '{3, 6, 8};
  foreach (counts[index]) begin
    settle_flat(counts[index]);
    check_raised(counts[index], 3, MODE_STEP, $sformatf("STEP at N=%0d", counts[index]));
    settle_flat(counts[index]);
    check_raised(counts[index], 3, MODE_RELEASE, $sformatf("RELEASE at N=%0d", counts[index]));
  end
endtask

// A count change from 8 to 7 and back in the middle of a pattern reseeds, and the first strobe
// after the reseed learns at the rate of the new count
task automatic test_ripple_rate_change();
  int slot;
  start_canceller(8);
  strobe_slot(0, example_pattern[0]);
  play_pattern(example_pattern, 1, 8 * 5 + 1);

  // 8 to 7 between strobes
  wait_clocks(20);
  active_count = phase_count_t'(7);
  strobe_slot(2, 600);
  if (last_seen() != 600) fail("8 to 7: reseed strobe corrected");
  check_raised(7, 3, MODE_LINEAR, "first learn after 8 to 7");

  // 7 to 8 in the strobe clock
  play_pattern(example_pattern, 4, 8 * 5);
  slot = 4;
  wait_carrier(slot * SlotClocks + 8);
  active_count = phase_count_t'(8);
  strobe_duty(600);
  ripple_seen.push_back(int'(dut.duty_q));
  ripple_slot_of.push_back(slot);
  if (last_seen() != 600) fail("7 to 8 in the strobe clock: not a reseed");
  check_raised(8, 5, MODE_LINEAR, "first learn after 7 to 8");
endtask

// Mostly a count at which the canceller is engaged, or half of the time four phases
bit pair_focus;

function automatic phase_count_t random_count();
  if (pair_focus && $urandom_range(0, 1) != 0) return phase_count_t'(4);
  if ($urandom_range(0, 3) != 0) return phase_count_t'($urandom_range(2, NumPhases));
  return phase_count_t'(1);
endfunction

// Random strobe streams with count changes, stops, fast modes and resets against the model
task automatic test_ripple_random();
  int length;
  int level;
  int swing[8];
  if (!$value$plusargs("CLOCKS=%d", length)) length = 300_000;
  while (clocks_run < length) begin
    int pick;
    if (clock_count == 0 || $urandom_range(0, 499) == 0) begin
      rst_n = 1'b0;
      set_idle_inputs();
      cfg.populated = phase_count_t'(NumPhases);
      cfg.dither_en = $urandom_range(0, 1);
      apply_reset();
      active_count = random_count();
      switching = 1'b1;
      level = $urandom_range(300, 7800);
      foreach (swing[slot]) swing[slot] = $urandom_range(0, 600) - 300;
    end

    // Mostly one strobe per slot, sometimes late or with a pause
    pick = $urandom_range(0, 99);
    if (pick < 80) wait_clocks(StrobeSpacing - 1);
    else if (pick < 95) wait_clocks($urandom_range(StrobeSpacing, 3 * StrobeSpacing));
    else wait_clocks($urandom_range(1, 2000));
    begin
      int slot = (clock_count % Period) / SlotClocks;
      int value = level + swing[slot] + $urandom_range(0, 40) - 20;
      if ($urandom_range(0, 49) == 0) value = $urandom_range(0, 1) ? 0 : 8191;
      if (value < 0) value = 0;
      if (value > 8191) value = 8191;
      strobe_duty(value);
    end

    pick = $urandom_range(0, 999);
    if (pick < 15) begin
      active_count = random_count();
    end else if (pick < 20) begin
      int back = int'(active_count);
      active_count = random_count();
      wait_clocks($urandom_range(1, 20));
      active_count = phase_count_t'(back);
    end else if (pick < 30) begin
      mode = $urandom_range(0, 1) ? MODE_STEP : MODE_RELEASE;
      wait_clocks($urandom_range(1, 400));
      mode = MODE_LINEAR;
    end else if (pick < 35) begin
      switching = 1'b0;
      wait_clocks($urandom_range(1, 500));
      switching = 1'b1;
    end else if (pick < 45) begin
      level = $urandom_range(300, 7800);
    end else if (pick < 50) begin
      foreach (swing[slot]) swing[slot] = $urandom_range(0, 600) - 300;
    end else if (pick < 60) begin
      for (int k = 0; k < NumPhases; k++) trim[k] = trim_t'($urandom_range(0, 200) - 100);
    end
  end
  $display("strobes: %0d bypassed, %0d reseeds, %0d in slot, %0d out of slot", model.bypassed,
           model.reseeds, model.in_slot, model.out_of_slot);
  if (pair_focus) begin
    $display("at four phases: %0d averaged, %0d unaveraged", model.averaged, model.unaveraged);
    if (model.averaged < 1000 || model.unaveraged < 20 || model.in_slot < 300)
      fail("too few strobes of some kind");
  end else if (model.in_slot < 1000 || model.out_of_slot < 20 || model.reseeds < 20 ||
               model.bypassed < 20) begin
    fail("too few strobes of some kind");
  end
endtask

// Pair average at four phases

// Strobe u as soon as the spacing allows and read the duty register
task automatic strobe_read(int value);
  strobe_duty(value);
  ripple_seen.push_back(int'(dut.duty_q));
  ripple_slot_of.push_back((last_strobe % Period) / SlotClocks);
endtask

task automatic expect_register(int value, int expected, string what);
  strobe_read(value);
  if (last_seen() != expected) begin
    fail($sformatf("%s: strobe of %0d left %0d in the duty register, expected %0d", what, value,
                   last_seen(), expected));
  end
endtask

// Wait until a strobe is allowed, so the next strobe_read comes in the present clock
task automatic wait_strobe_allowed();
  while (clock_count - last_strobe < StrobeSpacing) @(negedge clk);
endtask

task automatic test_average_example();
  int values[4] = '{1001, 1000, 1003, 998};
  int expected[4] = '{1001, 1001, 1002, 1001};
  start_canceller(4);
  foreach (values[index]) expect_register(values[index], expected[index], "example");

  // The mean of 1600 and 1632 is 1616, 101 counts with nothing to dither, where 1632 alone
  // would give 102. A fresh start keeps the canceller's corrections at 0.
  start_canceller(4);
  expect_register(1600, 1600, "pin check");
  expect_register(1632, 1616, "pin check");
  clear_logs();
  begin
    int strobe = last_strobe;
    int starts[4];
    for (int k = 0; k < 4; k++) starts[k] = first_start_after(strobe, spec_offset(4, k));
    wait_clock(strobe + 2 * Period);
    for (int k = 0; k < 4; k++) check_cycle(k, starts[k], 101, "pair average at the pins");
  end
endtask

task automatic test_average_count();
  start_canceller(4);
  expect_register(2000, 2000, "first at four");
  expect_register(2001, 2001, "paired");
  expect_register(2010, 2006, "paired");

  // Out to eight and back between strobes
  wait_clocks(10);
  active_count = phase_count_t'(8);
  expect_register(2100, 2100, "at eight");
  wait_clocks(10);
  active_count = phase_count_t'(4);
  expect_register(2200, 2200, "first back at four");
  expect_register(2203, 2202, "paired again");

  // Three for one clock between strobes
  wait_clocks(5);
  active_count = phase_count_t'(3);
  wait_clocks(1);
  active_count = phase_count_t'(4);
  expect_register(2300, 2300, "4 to 3 and back");
  expect_register(2301, 2301, "paired after 4 to 3 and back");

  // Count changes in the strobe clock itself
  wait_strobe_allowed();
  active_count = phase_count_t'(8);
  expect_register(2400, 2400, "to eight in the strobe clock");
  wait_strobe_allowed();
  active_count = phase_count_t'(4);
  expect_register(2500, 2500, "to four in the strobe clock");
  expect_register(2503, 2502, "paired after a change in the strobe clock");
  wait_strobe_allowed();
  active_count = phase_count_t'(5);
  expect_register(2600, 2600, "to five in the strobe clock");
  expect_register(2610, 2610, "at five");
  wait_strobe_allowed();
  active_count = phase_count_t'(4);
  expect_register(2620, 2620, "five to four in the strobe clock");
  expect_register(2625, 2623, "paired with a strobe that came in at four");
endtask

task automatic test_average_fast();
  start_canceller(4);
  expect_register(3000, 3000, "first");
  expect_register(3010, 3005, "paired");

  // Every strobe comes in its slot, and from the fourth on the canceller corrects u by what it
  // has learnt at 1/4 in every mode, so the u' of each such strobe is given in the comment

  // STEP between strobes clears the pair
  wait_clocks(10);
  mode = MODE_STEP;
  wait_clocks(20);
  mode = MODE_LINEAR;
  expect_register(3020, 3020, "first after STEP");
  expect_register(3021, 3021, "paired after STEP");  // u' 3022

  // A strobe during STEP, and the first one after it, go out unaveraged
  wait_clocks(10);
  mode = MODE_STEP;
  expect_register(3100, 3102, "in STEP");  // u' 3102
  wait_clocks(5);
  mode = MODE_LINEAR;
  expect_register(3101, 3106, "first after a strobe in STEP");  // u' 3106

  expect_register(3103, 3109, "paired after a strobe in STEP");  // u' 3111

  // RELEASE, left in the clock after its strobe
  mode = MODE_RELEASE;
  expect_register(2900, 2911, "in RELEASE");  // u' 2911
  mode = MODE_LINEAR;
  expect_register(2950, 2958, "first after RELEASE");  // u' 2958
  expect_register(2951, 2957, "paired after RELEASE");  // u' 2955

  // LINEAR again in the strobe clock, and STEP entered in the strobe clock
  mode = MODE_STEP;
  wait_strobe_allowed();
  mode = MODE_LINEAR;
  expect_register(3300, 3300, "LINEAR in the strobe clock");  // u' 3300
  expect_register(3302, 3306, "paired after LINEAR in the strobe clock");  // u' 3311
  wait_strobe_allowed();
  mode = MODE_STEP;
  expect_register(3400, 3398, "STEP in the strobe clock");  // u' 3398
  mode = MODE_LINEAR;
  expect_register(3404, 3414, "first after STEP in the strobe clock");  // u' 3414
  expect_register(3408, 3422, "paired after STEP in the strobe clock");  // u' 3429
endtask

task automatic test_average_switching();
  start_canceller(4);
  expect_register(4000, 4000, "first");
  expect_register(4002, 4001, "paired");

  // Stopped: strobes pass, and the first after the restart too
  wait_clocks(10);
  switching = 1'b0;
  expect_register(4100, 4100, "stopped");
  expect_register(4104, 4104, "stopped");
  wait_clocks(50);
  switching = 1'b1;
  expect_register(4200, 4200, "first after the restart");
  expect_register(4201, 4201, "paired after the restart");

  // Off for one clock between strobes
  wait_clocks(20);
  switching = 1'b0;
  wait_clocks(1);
  switching = 1'b1;
  expect_register(4300, 4300, "first after a one-clock stop");
  expect_register(4310, 4305, "paired after a one-clock stop");

  // Restart in the strobe clock
  switching = 1'b0;
  wait_strobe_allowed();
  switching = 1'b1;
  expect_register(4400, 4400, "restart in the strobe clock");
  expect_register(4401, 4401, "paired after a restart in the strobe clock");

  // Reset clears the pair
  apply_reset();
  expect_register(4500, 4500, "first after reset");
  expect_register(4520, 4510, "paired after reset");
endtask

// The mean stays in 0 to 8191 and rounds halves upward. Each pair starts afresh, so the
// canceller's corrections are 0.
task automatic test_average_bounds();
  int firsts[9] = '{0, 0, 8191, 8191, 0, 1, 0, 8190, 8191};
  int seconds[9] = '{0, 8191, 8191, 0, 1, 0, 8190, 8191, 8190};
  int expected[9] = '{0, 4096, 8191, 4096, 1, 1, 4095, 8191, 8191};
  int high_low[8] = '{0, 8191, 8191, 8191, 8191, 8191, 8191, 8191};
  int saturated[8] = '{8100, 100, 8191, 8191, 8191, 8191, 8191, 8191};
  int averaged[8] = '{512, 3584, 7168, 7168, 7168, 7168, 7168, 7680};
  foreach (firsts[index]) begin
    start_canceller(4);
    expect_register(firsts[index], firsts[index], "bounds, first of a pair");
    expect_register(seconds[index], expected[index], "bounds");
  end
  wait_clocks(2 * Period);

  // u' saturated inside a pair. With the pattern learnt, slot 1 corrects by 1023 and slot 0 by
  // -1024, so u of 100 in slot 1 gives u' of 0 after 1024 in slot 0, and 8100 in slot 0 gives
  // 8191 after 7168.
  start_canceller(4);
  strobe_slot(0, 0);
  play_pattern(high_low, 1, 8 * 100);
  play_pattern(high_low, 1, 8);
  play_pattern(saturated, 1, 8);
  foreach (averaged[index]) begin
    int seen = ripple_seen[ripple_seen.size()-8+index];
    if (seen != averaged[index]) begin
      fail($sformatf("saturated pair: duty %0d in slot %0d, expected %0d", seen,
                     (index + 1) % 8, averaged[index]));
    end
  end
endtask

// On-time credit: the example of the specification, at ton_min 8 and 30
task automatic run_credit_repay(int ton, string what);
  int master;
  int low;
  int repaid_short;
  int repaid_tail;

  cfg.ton_min = count_t'(ton);
  start_switching(NumPhases, 50 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 120);
  mode = MODE_RELEASE;
  wait_clock(master + 380);
  mode = MODE_LINEAR;
  wait_clock(master + 4 * Period);

  // Phases 0, 1, 6 and 7 hold +25, and a pulse of 25 is clamped to ton_min
  low = ton > 25 ? ton : 25;
  repaid_short = 50 - 25;
  if (low > repaid_short) repaid_tail = 50 - (25 - (50 - low));
  else repaid_tail = 50;
  for (int k = 0; k < 2; k++) begin
    check_cycle(k, master + spec_offset(NumPhases, k), 50, what);
    check_cycle(k, master + Period + spec_offset(NumPhases, k), low, what);
    check_cycle(k, master + 2 * Period + spec_offset(NumPhases, k), repaid_tail, what);
    check_cycle(k, master + 3 * Period + spec_offset(NumPhases, k), 50, what);
  end
  for (int k = 2; k < 6; k++) begin
    check_cycle(k, master + spec_offset(NumPhases, k), 0, what);
    check_cycle(k, master + Period + spec_offset(NumPhases, k), 75, what);
    check_cycle(k, master + 2 * Period + spec_offset(NumPhases, k), 50, what);
  end
  // Phase 6 samples in the first LINEAR clock and repays a cycle later
  check_cycle(6, master + 384, 50, what);
  check_cycle(6, master + Period + 384, low, what);
  check_cycle(6, master + 2 * Period + 384, repaid_tail, what);
  check_cycle(6, master + 3 * Period + 384, 50, what);
  check_cycle(7, master + 448, low, what);
  check_cycle(7, master + Period + 448, repaid_tail, what);
  check_cycle(7, master + 2 * Period + 448, 50, what);
endtask

// A clear before the removal and after it leaves every later pulse at n
task automatic run_credit_clear(int kind, string what);
  int master;
  int count;

  cfg.ton_min = count_t'(CfgDefault.dpwm.ton_min);
  start_switching(NumPhases, 50 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 120);
  mode = MODE_RELEASE;
  wait_clock(master + 380);
  mode = MODE_LINEAR;
  count = NumPhases;
  case (kind)
    // Stop for one clock before the removal
    0: begin
      wait_clock(master + 383);
      switching = 1'b0;
      wait_clock(master + 384);
      switching = 1'b1;
    end
    // Count change for one clock after the removal
    1: begin
      wait_clock(master + 390);
      active_count = phase_count_t'(NumPhases - 1);
      wait_clock(master + 391);
      active_count = phase_count_t'(NumPhases);
    end
    // Fault for one clock before the removal
    2: begin
      wait_clock(master + 382);
      fault = 1'b1;
      wait_clock(master + 383);
      fault = 1'b0;
    end
    default: ;
  endcase
  wait_clock(master + 5 * Period);
  for (int k = 0; k < count; k++) begin
    for (int cycle = 2; cycle < 4; cycle++) begin
      check_cycle(k, master + cycle * Period + spec_offset(NumPhases, k), 50, what);
    end
  end
endtask

task automatic test_credit_repay();
  run_credit_repay(int'(CfgDefault.dpwm.ton_min), "credit example");
  run_credit_repay(30, "credit example at ton_min 30");
  run_credit_clear(0, "credit cleared by a stop");
  run_credit_clear(1, "credit cleared by a count change");
  run_credit_clear(2, "credit cleared by a fault");
  $display("credit_repay: 5 cases checked");
endtask

// A RELEASE over phases 2 to 5 as in the example, then a STEP whose return to LINEAR in clock
// 380 + gap takes the credits before or after the first removal lands in clock 386
task automatic run_credit_double_exit(int gap, int tail, string what);
  int master;

  cfg.ton_min = count_t'(CfgDefault.dpwm.ton_min);
  start_switching(NumPhases, 50 * 16);
  clear_logs();
  master = 3 * Period;
  wait_clock(master + 120);
  mode = MODE_RELEASE;
  wait_clock(master + 380);
  mode = MODE_LINEAR;
  wait_clock(master + 382);
  mode = MODE_STEP;
  wait_clock(master + 380 + gap);
  mode = MODE_LINEAR;
  wait_clock(master + 4 * Period);

  // Every STEP pulse outside its window falls in the first LINEAR clock
  for (int k = 0; k < NumPhases; k++) begin
    if (k == 6) continue;
    if (width_of(k, master + 383) != gap - 2) begin
      fail($sformatf("%s: phase %0d STEP pulse width %0d, expected %0d", what, k,
                     width_of(k, master + 383), gap - 2));
    end
  end
  if (width_of(6, master + 383) != 52) begin
    fail($sformatf("%s: phase 6 STEP pulse width %0d, expected 52", what,
                   width_of(6, master + 383)));
  end

  // Phases 2 to 5 hold -25, phases 0, 1 and 7 hold +25 and phase 6 holds +25 or +23
  check_cycle(7, master + 448, 25, what);
  check_cycle(7, master + Period + 448, 50, what);
  for (int k = 0; k < 2; k++) begin
    check_cycle(k, master + Period + spec_offset(NumPhases, k), 25, what);
    check_cycle(k, master + 2 * Period + spec_offset(NumPhases, k), 50, what);
  end
  for (int k = 2; k < 6; k++) begin
    check_cycle(k, master + Period + spec_offset(NumPhases, k), 75, what);
    check_cycle(k, master + 2 * Period + spec_offset(NumPhases, k), 50, what);
  end
  check_cycle(6, master + Period + 384, tail, what);
  check_cycle(6, master + 2 * Period + 384, 50, what);
endtask

// A second return within five clocks cancels the first removal and takes out the mean of both
task automatic test_credit_double_exit();
  // H = -184 after clock 384, so m = -23 and nothing of the first removal stays
  run_credit_double_exit(4, 25, "return at x + 4");
  // The first removal lands in clock 386 and stays, H = 30 and m = 4
  run_credit_double_exit(6, 27, "return at x + 6");
  $display("credit_double_exit: 2 cases checked");
endtask

// Every phase ends a single fast mode with the same on-time, because the repayment takes out
// exactly each phase's deviation from the mean of the driving phases
task automatic run_credit_event(int first_mode, int start, int length, int second_length,
                                int n, string what);
  int master;
  int high[NumPhases];
  int begin_clock[NumPhases];
  int span;
  int clock;

  start_switching(NumPhases, n * 16);
  master = 3 * Period;
  span = 9 * Period;
  // Each phase's window starts with its cycle before the event, whose pulse the event can cut
  for (int k = 0; k < NumPhases; k++) begin
    high[k] = 0;
    begin_clock[k] = master - Period + spec_offset(NumPhases, k) + 1;
  end
  for (clock = master - Period; clock < master + span; clock++) begin
    wait_clock(clock);
    if (clock == master + start) mode = fast_mode_e'(first_mode);
    if (clock == master + start + length) begin
      mode = second_length > 0 ? (first_mode == MODE_STEP ? MODE_RELEASE : MODE_STEP) : MODE_LINEAR;
    end
    if (clock == master + start + length + second_length) mode = MODE_LINEAR;
    for (int k = 0; k < NumPhases; k++) begin
      if (clock >= begin_clock[k] && clock < begin_clock[k] + span && pwm[k] === 1'b1) high[k]++;
    end
  end
  for (int k = 1; k < NumPhases; k++) begin
    if (high[k] != high[0]) begin
      fail($sformatf("%s: phase %0d on-time %0d, phase 0 %0d", what, k, high[k], high[0]));
    end
  end
endtask

task automatic test_credit_zero_sum();
  int starts[8] = '{0, 37, 101, 190, 255, 300, 411, 480};
  int events;

  events = 0;
  foreach (starts[i]) begin
    for (int j = 0; j < 4; j++) begin
      // Lengths from about toff_min to over half a carrier cycle
      run_credit_event(MODE_RELEASE, starts[i], 20 + 80 * j, 0, 100,
                       $sformatf("RELEASE at %0d for %0d", starts[i], 20 + 80 * j));
      run_credit_event(MODE_STEP, starts[i], 10 + 40 * j, 0, 100,
                       $sformatf("STEP at %0d for %0d", starts[i], 10 + 40 * j));
      events += 2;
    end
    run_credit_event(MODE_STEP, starts[i], 60, 200, 100,
                     $sformatf("STEP into RELEASE at %0d", starts[i]));
    run_credit_event(MODE_RELEASE, starts[i], 200, 40, 100,
                     $sformatf("RELEASE into STEP at %0d", starts[i]));
    events += 2;
  end
  $display("credit_zero_sum: %0d events, every phase with equal on-time", events);
endtask

// Three modes, then LINEAR, with exits that follow within a few clocks. Every phase must end with its LINEAR on-time
// plus the removals that the rule of the specification lands, computed here from the pins and
// the on-windows. A return to LINEAR within five clocks cancels the removal still pending.
task automatic run_credit_exits(int start, int lengths[3], fast_mode_e modes[3], int n,
                                string what);
  int master;
  int span;
  int high[NumPhases];
  int begin_clock[NumPhases];
  int counted;
  int landed;
  int pending_clock;
  int pending_mean;
  int change_at;
  int step_index;
  int expected;
  fast_mode_e previous;

  start_switching(NumPhases, n * 16);
  master = 3 * Period;
  span = 9 * Period;
  for (int k = 0; k < NumPhases; k++) begin
    high[k] = 0;
    begin_clock[k] = master - Period + spec_offset(NumPhases, k) + 1;
  end
  counted = 0;
  landed = 0;
  pending_clock = -1;
  pending_mean = 0;
  step_index = 0;
  change_at = master + start;
  previous = MODE_LINEAR;

  for (int clock = master - Period; clock < master + span; clock++) begin
    wait_clock(clock);
    if (step_index <= 3 && clock == change_at) begin
      mode = step_index < 3 ? modes[step_index] : MODE_LINEAR;
      if (step_index < 3) change_at += lengths[step_index];
      step_index++;
    end

    // Pin of this clock against the wish of the last one
    for (int k = 0; k < NumPhases; k++) begin
      int position = (clock - 1 - spec_offset(NumPhases, k)) % Period;
      if (pwm[k] === 1'b1) counted++;
      if (position < n) counted--;
      if (clock >= begin_clock[k] && clock < begin_clock[k] + span && pwm[k] === 1'b1) high[k]++;
    end

    // Removals as the specification lands them
    if (clock == pending_clock) begin
      landed += pending_mean;
      pending_clock = -1;
    end
    if (mode == MODE_LINEAR && previous != MODE_LINEAR) begin
      int sum = counted - NumPhases * landed;
      pending_clock = clock + 6;
      pending_mean = (sum * 4096 + 16384) >>> 15;
    end
    previous = mode;
  end

  expected = 9 * n + landed;
  for (int k = 0; k < NumPhases; k++) begin
    if (high[k] != expected) begin
      fail($sformatf("%s: phase %0d on-time %0d, expected %0d", what, k, high[k], expected));
    end
  end
endtask

task automatic test_credit_exits();
  int starts[4] = '{0, 101, 255, 411};
  int events;

  events = 0;
  foreach (starts[i]) begin
    run_credit_exits(starts[i], '{96, 1, 1}, '{MODE_STEP, MODE_LINEAR, MODE_RELEASE}, 100,
                     $sformatf("STEP, RELEASE two clocks after its exit, at %0d", starts[i]));
    run_credit_exits(starts[i], '{200, 1, 4}, '{MODE_RELEASE, MODE_LINEAR, MODE_STEP}, 100,
                     $sformatf("RELEASE, STEP five clocks after its exit, at %0d", starts[i]));
    run_credit_exits(starts[i], '{60, 3, 2}, '{MODE_STEP, MODE_LINEAR, MODE_RELEASE}, 100,
                     $sformatf("STEP, RELEASE five clocks after its exit, at %0d", starts[i]));
    run_credit_exits(starts[i], '{96, 2, 4}, '{MODE_STEP, MODE_LINEAR, MODE_RELEASE}, 100,
                     $sformatf("STEP, RELEASE six clocks after its exit, at %0d", starts[i]));
    events += 4;
  end
  $display("credit_exits: %0d events, every phase with its LINEAR on-time and the removals",
           events);
endtask
