// Rise tests of tb_top: fast mode after load rises that meet a recovery

localparam real RiseLow = 33.0;
localparam real RiseHigh = 73.0;
localparam int RiseHighClocks = 199;
localparam int RiseLowClocks = 296;
localparam int RisePeriods = 40;
localparam real RiseJudgedAmps = 40.0;
localparam real RiseApproachSlew = 2.0;
localparam int RiseWatchClocks = 400;
localparam int RiseBinClocks = 8;

typedef struct {
  int index;
  int delay;
  int clocks;
  fast_mode_e mode;
  bit lockout;
  longint since_release;
  bit released;
  int start_d;
  string samples;
} rise_result_t;

// Latest RELEASE exit, from the mode at the DPWM input
longint unsigned rise_release_exit_clock = 0;
bit rise_release_seen = 1'b0;
fast_mode_e rise_mode_q = MODE_LINEAR;

always @(negedge clk) begin
  if (!rst_n) begin
    rise_release_seen = 1'b0;
    rise_mode_q = MODE_LINEAR;
  end else begin
    if (rise_mode_q == MODE_RELEASE && fast_mode != MODE_RELEASE) begin
      rise_release_exit_clock = clock_count;
      rise_release_seen = 1'b1;
    end
    rise_mode_q = fast_mode;
  end
end

function automatic bit pins_all_high();
  logic [NumPhases-1:0] mask;
  mask = populated_mask();
  return (pwm & pwm_oe & mask) === mask;
endfunction

// Start a rise to amps in this clock and count the clocks to every populated
// phase high at the pins, -1 when that does not come within the window
// The pins read at the negedge in which the load is set are those of the
// first clock that carries the new load, so a STEP already on gives 0. The
// detector samples of the window are kept for the log of a late rise. With
// fresh set, the pins count only after they have left all-high once, because
// the pins trail mode_o by a clock and would otherwise time a rise started in
// the first clock after a STEP exit at 0.
task automatic watch_rise(input real amps, input int window, inout rise_result_t result,
                          input bit fresh = 1'b0);
  /*verilator no_inline_task*/
  bit counting;
  counting = !fresh;
  result.clocks = -1;
  result.mode = fast_mode;
  result.lockout = fast_status.lockout;
  result.start_d = int'($signed(u_dut.u_step_detector.status_o.d));
  result.since_release = -1;
  if (rise_release_seen && fast_mode != MODE_RELEASE)
    result.since_release = longint'(clock_count - rise_release_exit_clock);
  result.samples = "";
  u_plant.step_load(amps, StepSlew);
  for (int k = 0; k < window; k++) begin
    if (!pins_all_high()) counting = 1'b1;
    if (counting && result.clocks < 0 && pins_all_high()) result.clocks = k;
    if (detect_sample_valid === 1'b1)
      result.samples = {result.samples, $sformatf(
                        " %0d:%0d", k, $signed(u_dut.u_step_detector.status_o.d)),
                        detect_step_event === 1'b1 ? "S" : "",
                        u_dut.u_step_detector.sample_o.relock === 1'b1 ? "R" : "",
                        fast_status.lockout === 1'b1 ? "L" : ""};
    @(negedge clk);
  end
endtask

task automatic rise_up_to(input real amps, input string what);
  /*verilator no_inline_task*/
  real mean;
  real distance;
  distance = amps - u_plant.load_goal;
  if (distance < 0.0) distance = -distance;
  u_plant.set_load(amps, RiseApproachSlew);
  wait_us(distance / RiseApproachSlew);
  settle_output(200, what, mean);
endtask

// Distribution of the judged rises, worst first, and the verdict
task automatic report_rises(input rise_result_t rises[$], input bit judged, input string what);
  /*verilator no_inline_task*/
  int worst;
  int missed;
  int late;
  int low;
  int high;
  int histogram[int];
  real mean;
  int file;

  if (rises.size() == 0) return;
  worst = 0;
  missed = 0;
  late = 0;
  low = 1 << 30;
  high = -1;
  mean = 0.0;
  foreach (rises[i]) begin
    if (rises[i].clocks < 0) begin
      missed++;
      worst = i;
    end else begin
      if (rises[i].clocks > DetectLimitClocks) late++;
      if (rises[i].clocks < low) low = rises[i].clocks;
      if (rises[i].clocks > high) high = rises[i].clocks;
      mean += real'(rises[i].clocks);
      if (!histogram.exists(rises[i].clocks / RiseBinClocks)) histogram[rises[i].clocks / RiseBinClocks] = 0;
      histogram[rises[i].clocks / RiseBinClocks]++;
      if (rises[worst].clocks >= 0 && rises[i].clocks > rises[worst].clocks) worst = i;
    end
  end
  if (rises.size() > missed) mean /= real'(rises.size() - missed);

  note($sformatf("%s: %0d rises, fast mode at the pins after %0d to %0d clocks (mean %.1f), %0d past %0d clocks, %0d without",
                 what, rises.size(), low, high, mean, late, DetectLimitClocks, missed));
  foreach (histogram[b])
    note($sformatf("  %3d to %3d clocks: %0d", b * RiseBinClocks, b * RiseBinClocks + RiseBinClocks - 1,
                   histogram[b]));
  note($sformatf("worst: rise %0d, %0d clocks (%.1f ns), mode %s, lockout %0d and d %0d at its start, %0d clocks after the last RELEASE exit",
                 rises[worst].index, rises[worst].clocks, rises[worst].clocks * ClockNs,
                 rises[worst].mode.name(), rises[worst].lockout, rises[worst].start_d,
                 rises[worst].since_release));

  file = $fopen({out_dir, "/rises.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "# %s", what);
    $fdisplay(file, "# rise delay clocks mode lockout since_release_exit released start_d");
    foreach (rises[i])
      $fdisplay(file, "%0d %0d %0d %s %0d %0d %0d %0d", rises[i].index, rises[i].delay,
                rises[i].clocks, rises[i].mode.name(), rises[i].lockout, rises[i].since_release,
                rises[i].released, rises[i].start_d);
    $fclose(file);
  end

  if (!judged) return;
  foreach (rises[i]) begin
    if (rises[i].clocks < 0 || rises[i].clocks > DetectLimitClocks)
      note($sformatf("rise %0d, delay %0d, d %0d at its start, samples as clock:d and flags (S step event, R relock, L lockout):%s",
                     rises[i].index, rises[i].delay, rises[i].start_d, rises[i].samples));
    if (rises[i].clocks < 0)
      fail($sformatf("%s: rise %0d gets no fast mode within %0d clocks", what, rises[i].index,
                     rises[i].delay < 0 ? RiseHighClocks : RiseWatchClocks));
    else
      check(rises[i].clocks <= DetectLimitClocks, $sformatf(
            "%s: rise %0d gets fast mode after %0d clocks (limit %0d)", what, rises[i].index,
            rises[i].clocks, DetectLimitClocks));
  end
endtask

// Target 3 under a repetitive load
// The load alternates between +LOW and +HIGH amperes, rising at 400 A/us and
// holding +HIGH_CLOCKS clocks from the start of each rise, then falling at
// 400 A/us and holding +LOW_CLOCKS, for +PERIODS periods at +VID. The first
// rise starts +OFFSET clocks after a conversion. Every rise of 40 A or more
// must put every populated phase high within 96 clocks of its start.
task automatic test_rise_in_recovery();
  /*verilator no_inline_task*/
  bit ok;
  int vid;
  int periods;
  int high_clocks;
  int low_clocks;
  int offset;
  real low_amps;
  real high_amps;
  rise_result_t result;
  rise_result_t rises[$];
  longint unsigned steps;
  longint unsigned releases;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("PERIODS=%d", periods)) periods = RisePeriods;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = RiseLow;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = RiseHigh;
  if (!$value$plusargs("HIGH_CLOCKS=%d", high_clocks)) high_clocks = RiseHighClocks;
  if (!$value$plusargs("LOW_CLOCKS=%d", low_clocks)) low_clocks = RiseLowClocks;
  if (!$value$plusargs("OFFSET=%d", offset)) offset = 0;

  begin_test(SoftStartClocks + 1000 * ClocksPerUs +
             longint'(periods) * (high_clocks + low_clocks));
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  if (vid != BootVid) move_vid(vid);
  read_oc_phase_level();
  rise_up_to(low_amps, "before the rises");
  align_to_sample(0);
  repeat (offset) @(negedge clk);

  steps = step_entries;
  releases = release_entries;
  sample_watch_peak = 0;
  sample_watch_phase = 0;
  sample_watch_on = 1'b1;
  for (int period = 0; period < periods; period++) begin
    result.index = period;
    result.delay = -1;
    result.released = 1'b0;
    watch_rise(high_amps, high_clocks, result);
    rises.push_back(result);
    u_plant.step_load(low_amps, StepSlew);
    repeat (low_clocks) @(negedge clk);
  end
  sample_watch_on = 1'b0;

  note($sformatf("%0d periods of %.1f and %.1f A, %0d and %0d clocks, at VID %0d: %0d STEP and %0d RELEASE entries, largest current sample %0d on phase %0d",
                 periods, low_amps, high_amps, high_clocks, low_clocks, vid, step_entries - steps,
                 release_entries - releases, sample_watch_peak, sample_watch_phase));
  report_rises(rises, high_amps - low_amps >= RiseJudgedAmps,
               $sformatf("%.0f to %.0f A at VID %0d", low_amps, high_amps, vid));
  check(fault === 1'b0, "fault during the rises");
  check(sample_watch_peak < oc_phase_level_read, $sformatf(
        "phase %0d current sample %0d reaches the per-phase OC level %0d", sample_watch_phase,
        sample_watch_peak, oc_phase_level_read));
endtask

// Single rises a set time after a release
// From +HIGH the load falls to +LOW at 400 A/us and rises back at 400 A/us
// the given number of clocks after the start of the fall, once for each
// entry of +DELAYS. The output settles at +HIGH between the cases.
task automatic test_rise_after_release();
  /*verilator no_inline_task*/
  bit ok;
  int vid;
  int offset;
  real low_amps;
  real high_amps;
  real mean;
  string delays_text;
  real delays[$];
  rise_result_t result;
  rise_result_t rises[$];
  longint unsigned releases;
  string what;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = RiseLow;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = RiseHigh;
  if (!$value$plusargs("OFFSET=%d", offset)) offset = 0;
  if (!$value$plusargs("DELAYS=%s", delays_text)) delays_text = "100,200,300,400,500,700";
  parse_amps(delays_text, delays);
  check(delays.size() > 0, $sformatf("bad delay list: +DELAYS=%s", delays_text));

  begin_test(SoftStartClocks + (600 + 300 * longint'(delays.size())) * ClocksPerUs);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  if (vid != BootVid) move_vid(vid);
  rise_up_to(high_amps, "before the releases");

  foreach (delays[i]) begin
    what = $sformatf("rise %0d clocks after the release", int'(delays[i]));
    settle_output(200, what, mean);
    align_to_sample(offset % SampleSpacing);
    releases = release_entries;
    u_plant.step_load(low_amps, StepSlew);
    repeat (int'(delays[i])) @(negedge clk);
    result.index = i;
    result.delay = int'(delays[i]);
    result.released = release_entries != releases;
    watch_rise(high_amps, RiseWatchClocks, result);
    rises.push_back(result);
    note($sformatf("%s: %0d RELEASE entries, mode %s and lockout %0d at the rise, fast mode at the pins after %0d clocks",
                   what, release_entries - releases, result.mode.name(), result.lockout,
                   result.clocks));
  end
  settle_output(200, "after the last rise", mean);

  report_rises(rises, high_amps - low_amps >= RiseJudgedAmps,
               $sformatf("%.0f A release and rise at VID %0d", high_amps - low_amps, vid));
  check(fault === 1'b0, "fault during the rises");
endtask

// A second rise soon after the STEP of the first
// From +LOW the load rises to +MID at 400 A/us, and once the STEP of that rise
// has ended it rises again to +HIGH at 400 A/us, the given number of clocks
// after the STEP exit, once for each entry of +DELAYS. The load returns to
// +LOW slowly and the output settles between the cases. The first rise of
// each case starts +OFFSET clocks after a conversion, plus one clock more at
// every case, so the exits fall at several places against the samples.
task automatic test_rise_after_step();
  /*verilator no_inline_task*/
  bit ok;
  int vid;
  int offset;
  real low_amps;
  real mid_amps;
  real high_amps;
  string delays_text;
  real delays[$];
  rise_result_t result;
  rise_result_t rises[$];
  longint unsigned steps;
  longint unsigned since_exit;
  bit step_seen;
  bit exit_seen;
  longint unsigned exit_clock;
  string what;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = 20.0;
  if (!$value$plusargs("MID=%f", mid_amps)) mid_amps = 60.0;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = 100.0;
  if (!$value$plusargs("OFFSET=%d", offset)) offset = 0;
  if (!$value$plusargs("DELAYS=%s", delays_text)) delays_text = "100,110,120,130,140,150";
  parse_amps(delays_text, delays);
  check(delays.size() > 0, $sformatf("bad delay list: +DELAYS=%s", delays_text));

  begin_test(SoftStartClocks + (600 + 300 * longint'(delays.size())) * ClocksPerUs);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  if (vid != BootVid) move_vid(vid);

  foreach (delays[i]) begin
    what = $sformatf("rise %0d clocks after a STEP exit", int'(delays[i]));
    rise_up_to(low_amps, what);
    align_to_sample((offset + i) % SampleSpacing);

    // First rise and the end of its STEP
    step_seen = 1'b0;
    exit_seen = 1'b0;
    u_plant.step_load(mid_amps, StepSlew);
    repeat (RiseWatchClocks) begin
      @(negedge clk);
      if (fast_mode == MODE_STEP) begin
        step_seen = 1'b1;
      end else if (step_seen) begin
        exit_seen = 1'b1;
        exit_clock = clock_count;
        break;
      end
    end
    check(exit_seen, $sformatf("%s: the first rise got no STEP that ended within %0d clocks",
                               what, RiseWatchClocks));
    if (!exit_seen) continue;

    // Second rise
    since_exit = clock_count - exit_clock;
    if (since_exit < longint'(delays[i])) repeat (int'(longint'(delays[i]) - since_exit)) @(negedge clk);
    result.index = i;
    result.delay = int'(delays[i]);
    result.released = 1'b0;
    steps = step_entries;
    watch_rise(high_amps, RiseWatchClocks, result);
    rises.push_back(result);
    note($sformatf("%s: lockout %0d at the rise, %0d STEP entries, fast mode at the pins after %0d clocks",
                   what, result.lockout, step_entries - steps, result.clocks));
  end
  rise_up_to(low_amps, "after the last rise");

  report_rises(rises, high_amps - mid_amps >= RiseJudgedAmps,
               $sformatf("%.0f A rise after a STEP at VID %0d", high_amps - mid_amps, vid));
  check(rises.size() == delays.size(), $sformatf("%0d of %0d cases reached the second rise",
                                                 rises.size(), delays.size()));
  check(fault === 1'b0, "fault during the rises");
endtask

// Clocks after a load change until the mode at the DPWM input leaves a mode
// it has entered, with exit_clock the first clock shown in the next mode
task automatic wait_mode_exit(input fast_mode_e mode, input int window, output bit seen,
                              output fast_mode_e next_mode, output longint unsigned exit_clock);
  /*verilator no_inline_task*/
  bit entered;
  seen = 1'b0;
  entered = 1'b0;
  next_mode = MODE_LINEAR;
  exit_clock = 0;
  repeat (window) begin
    @(negedge clk);
    if (fast_mode == mode) begin
      entered = 1'b1;
    end else if (entered) begin
      seen = 1'b1;
      next_mode = fast_mode;
      exit_clock = clock_count;
      break;
    end
  end
endtask

// Rises placed in the lockout that follows an exit
// With +EXIT=release the load falls from +HIGH to +LOW and rises back to
// +HIGH the given number of clocks after the RELEASE exit, so inside the STEP
// lockout. With +EXIT=step it rises from +LOW to +MID and on to +HIGH the
// given number of clocks after the STEP exit, inside the RELEASE lockout.
// Every load change runs at 400 A/us, once for each entry of +DELAYS, at
// +PHASES populated phases and +VID with every other setting at reset. The
// first load change of case i starts +OFFSET + i clocks after a conversion.
task automatic test_rise_in_lockout();
  /*verilator no_inline_task*/
  bit ok;
  bit from_release;
  bit exit_seen;
  int vid;
  int phases;
  int offset;
  int in_lockout;
  real low_amps;
  real mid_amps;
  real high_amps;
  real start_amps;
  real first_amps;
  real judged_amps;
  real mean;
  string exit_text;
  string kind;
  string delays_text;
  real delays[$];
  fast_mode_e first_mode;
  fast_mode_e next_mode;
  rise_result_t result;
  rise_result_t rises[$];
  longint unsigned steps;
  longint unsigned since_exit;
  longint unsigned exit_clock;
  string what;

  if (!$value$plusargs("EXIT=%s", exit_text)) exit_text = "release";
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = 20.0;
  if (!$value$plusargs("MID=%f", mid_amps)) mid_amps = 60.0;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = 60.0;
  if (!$value$plusargs("OFFSET=%d", offset)) offset = 0;
  if (!$value$plusargs("DELAYS=%s", delays_text)) delays_text = "0,48,96,144,192";
  parse_amps(delays_text, delays);
  check(delays.size() > 0, $sformatf("bad delay list: +DELAYS=%s", delays_text));
  check(exit_text == "release" || exit_text == "step", $sformatf("bad exit: +EXIT=%s", exit_text));
  check(high_amps <= RatedPerPhase * phases, $sformatf(
        "+HIGH=%.0f is past the rated current of %0d phases", high_amps, phases));

  from_release = exit_text == "release";
  if (from_release) begin
    start_amps = high_amps;
    first_amps = low_amps;
    first_mode = MODE_RELEASE;
    kind = "RELEASE";
    judged_amps = high_amps - low_amps;
  end else begin
    start_amps = low_amps;
    first_amps = mid_amps;
    first_mode = MODE_STEP;
    kind = "STEP";
    judged_amps = high_amps - mid_amps;
  end

  begin_test(SoftStartClocks + (600 + 300 * longint'(delays.size())) * ClocksPerUs);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  if (vid != BootVid) move_vid(vid);
  rise_up_to(start_amps, "before the rises");
  note($sformatf("%0d phases at VID %0d, %0d cases of %.0f to %.0f to %.0f A, rise timed from the %s exit",
                 phases, vid, delays.size(), start_amps, first_amps, high_amps, kind));

  foreach (delays[i]) begin
    what = $sformatf("rise %0d clocks after the %s exit", int'(delays[i]), kind);
    if (from_release) settle_output(200, what, mean);
    else rise_up_to(start_amps, what);
    align_to_sample((offset + i) % SampleSpacing);

    // First load change and the end of its mode
    u_plant.step_load(first_amps, StepSlew);
    wait_mode_exit(first_mode, RiseWatchClocks + int'(CfgDefault.fast.release_max_clocks),
                   exit_seen, next_mode, exit_clock);
    check(exit_seen && next_mode == MODE_LINEAR, $sformatf(
          "%s: the first load change got no %s that ended in LINEAR (next mode %s)", what, kind,
          next_mode.name()));
    if (!exit_seen || next_mode != MODE_LINEAR) continue;

    // Judged rise
    since_exit = clock_count - exit_clock;
    if (since_exit < longint'(delays[i])) repeat (int'(longint'(delays[i]) - since_exit)) @(negedge clk);
    result.index = i;
    result.delay = int'(delays[i]);
    result.released = from_release;
    steps = step_entries;
    watch_rise(high_amps, RiseWatchClocks, result, 1'b1);
    rises.push_back(result);
    note($sformatf("%s: mode %s, lockout %0d and d %0d at the rise, %0d STEP entries, fast mode at the pins after %0d clocks",
                   what, result.mode.name(), result.lockout, result.start_d, step_entries - steps,
                   result.clocks));
  end
  if (from_release) settle_output(200, "after the last rise", mean);
  else rise_up_to(start_amps, "after the last rise");

  in_lockout = 0;
  foreach (rises[i]) in_lockout += rises[i].lockout;
  note($sformatf("%0d of %0d rises start in a lockout", in_lockout, rises.size()));
  report_rises(rises, judged_amps >= RiseJudgedAmps, $sformatf(
               "%.0f A rise after a %s exit, %0d phases at VID %0d", judged_amps, kind, phases,
               vid));
  check(rises.size() == delays.size(), $sformatf("%0d of %0d cases reached the judged rise",
                                                 rises.size(), delays.size()));
  check(fault === 1'b0, "fault during the rises");
endtask

task automatic run_rise_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "rise_in_recovery": test_rise_in_recovery();
    "rise_after_release": test_rise_after_release();
    "rise_after_step": test_rise_after_step();
    "rise_in_lockout": test_rise_in_lockout();
    default: found = 1'b0;
  endcase
endtask
