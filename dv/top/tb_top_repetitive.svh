// Repetitive rated loads: long runs at and around 1 MHz, and a period sweep

localparam int RepeatAveragePeriods = 50;
localparam int RepeatSurplusPeriods = 10;
localparam int RepeatReportedPeriods = 5;
localparam int RepeatLead = 100;
localparam int RepeatSweepPeriods = 60;
localparam int RepeatSweepFromNs = 500;
localparam int RepeatSweepToNs = 2700;
localparam int RepeatSweepStepNs = 100;
localparam int RepeatRestartUs = 50;
localparam real RepeatBand = 10.0;
localparam real RepeatBandTwo = 14.0;

// Figures of the latest run of load periods
int repeat_done;
int repeat_missed;
int repeat_chatter;
longint unsigned repeat_steps;
longint unsigned repeat_releases;
real repeat_detect_worst;
real repeat_low_error;
real repeat_high_error;
real repeat_first_surplus;
real repeat_last_surplus;
bit repeat_faulted;
real repeat_average[NumPhases];
logic [NumPhases-1:0] repeat_driven;
int repeat_active;
real repeat_mean;
real repeat_deviation;
int repeat_deviation_phase;

// Rail up at the low load, then the lead at that load
// A populated count other than the default turns phase management off, so
// that count is the active count.
task automatic prepare_repetitive(input int vid, input real low_amps, input bit fast_on,
                                  input int lead_cycles, input int phases);
  /*verilator no_inline_task*/
  bit ok;
  real mean;

  if (phases != CfgDefault.dpwm.populated) begin
    set_phase_management(1'b0);
    set_populated(phases);
  end
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (vid != BootVid) move_vid(vid);
  if (low_amps != 5.0) begin
    u_plant.set_load(low_amps, 2.0);
    wait_us((low_amps > 5.0 ? low_amps - 5.0 : 5.0 - low_amps) / 2.0);
  end
  settle_output(100, "before the steps", mean);
  if (!fast_on) set_fast_enable(1'b0);
  wait_clocks(lead_cycles * ClocksPerCycle);
endtask

// Phase 0 rises one clock after the master cycle start, so its edge at the
// pins places the first load rise against the carrier and the ADC strobes
task automatic align_to_phase0(input int offset);
  /*verilator no_inline_task*/
  logic pwm_q;
  longint unsigned limit;
  bit found;

  pwm_q = 1'b1;
  found = 1'b0;
  limit = clock_count + 2 * ClocksPerCycle;
  while (!found && clock_count < limit) begin
    @(negedge clk);
    found = pwm[0] === 1'b1 && pwm_oe[0] === 1'b1 && pwm_q !== 1'b1;
    pwm_q = pwm[0];
  end
  check(found, "phase 0 did not rise within two carrier cycles");
  repeat (offset) @(negedge clk);
endtask

// Load periods of high_clocks at high_amps and low_clocks at low_amps, each
// edge at 400 A/us
// A rise is missed when the pins show no fast-mode start within 250 ns of
// its first clock. The phase averages are the inductor currents over the
// last 50 periods (all of them in a shorter run), taken over the phases
// whose drive stayed enabled in every clock of that window. A latched fault
// ends the run at the end of its period and leaves no phase average.
task automatic run_load_periods(input real low_amps, input real high_amps, input int high_clocks,
                                input int low_clocks, input int periods);
  /*verilator no_inline_task*/
  longint unsigned period_steps;
  longint unsigned period_releases;
  longint unsigned rises;
  longint unsigned average_clocks;
  int average_from;
  int detect_clocks;
  bit seen;
  real detect;
  real e;
  real surplus;
  real peak_surplus[$];
  real sum[NumPhases];

  average_from = periods > RepeatAveragePeriods ? periods - RepeatAveragePeriods : 0;
  detect_clocks = high_clocks < DetectLimitClocks ? high_clocks : DetectLimitClocks;
  repeat_done = 0;
  repeat_missed = 0;
  repeat_chatter = 0;
  repeat_steps = step_entries;
  repeat_releases = release_entries;
  repeat_detect_worst = 0.0;
  repeat_low_error = 0.0;
  repeat_high_error = 0.0;
  repeat_first_surplus = -1e3;
  repeat_last_surplus = -1e3;
  repeat_faulted = 1'b0;
  repeat_driven = '1;
  average_clocks = 0;
  foreach (sum[k]) sum[k] = 0.0;

  for (int period = 0; period < periods; period++) begin
    period_steps = step_entries;
    period_releases = release_entries;
    rises = pins_fast_rises;
    seen = 1'b0;
    peak_surplus.push_back(-1e3);
    u_plant.step_load(high_amps, StepSlew);
    for (int clock = 0; clock < high_clocks + low_clocks; clock++) begin
      if (clock == high_clocks) u_plant.step_load(low_amps, StepSlew);
      @(negedge clk);

      // Fast-mode start at the pins
      if (!seen && clock < detect_clocks && pins_fast_rises != rises) begin
        seen = 1'b1;
        detect = detect_ns_since_step();
        if (detect > repeat_detect_worst) repeat_detect_worst = detect;
      end

      // Output error, fault and surplus current
      e = setpoint() - u_plant.vout;
      if (e > repeat_high_error) repeat_high_error = e;
      if (e < repeat_low_error) repeat_low_error = e;
      if (fault === 1'b1) repeat_faulted = 1'b1;
      surplus = u_plant.i_total - u_plant.i_load;
      if (surplus > peak_surplus[period]) peak_surplus[period] = surplus;

      // Phase averages
      if (period >= average_from) begin
        for (int k = 0; k < NumPhases; k++) begin
          sum[k] += u_plant.il[k];
          if (pwm_oe[k] !== 1'b1) repeat_driven[k] = 1'b0;
        end
        average_clocks++;
      end
    end

    if (!seen) begin
      repeat_missed++;
      if (repeat_missed <= RepeatReportedPeriods)
        note($sformatf("period %0d: no fast-mode start within %0d clocks of the rise", period,
                       detect_clocks));
    end
    if (step_entries - period_steps > 1 || release_entries - period_releases > 1) begin
      repeat_chatter++;
      if (repeat_chatter <= RepeatReportedPeriods)
        note($sformatf("period %0d: %0d STEP and %0d RELEASE entries", period,
                       step_entries - period_steps, release_entries - period_releases));
    end
    if (repeat_faulted) break;
    repeat_done++;
  end
  repeat_steps = step_entries - repeat_steps;

  // Peak surplus current of the first and the last periods run
  foreach (peak_surplus[period]) begin
    if (period < RepeatSurplusPeriods && peak_surplus[period] > repeat_first_surplus)
      repeat_first_surplus = peak_surplus[period];
    if (period + RepeatSurplusPeriods >= peak_surplus.size() &&
        peak_surplus[period] > repeat_last_surplus)
      repeat_last_surplus = peak_surplus[period];
  end
  repeat_releases = release_entries - repeat_releases;

  // Deviation of every driven phase from the mean of the driven phases,
  // none after a fault
  if (repeat_faulted) average_clocks = 0;
  repeat_active = 0;
  repeat_mean = 0.0;
  for (int k = 0; k < NumPhases; k++) begin
    repeat_average[k] = average_clocks > 0 ? sum[k] / real'(average_clocks) : 0.0;
    if (average_clocks == 0) repeat_driven[k] = 1'b0;
    if (repeat_driven[k]) begin
      repeat_active++;
      repeat_mean += repeat_average[k];
    end
  end
  if (repeat_active > 0) repeat_mean /= real'(repeat_active);
  repeat_deviation = 0.0;
  repeat_deviation_phase = 0;
  for (int k = 0; k < NumPhases; k++) begin
    if (repeat_driven[k] &&
        (repeat_average[k] - repeat_mean > repeat_deviation ||
         repeat_mean - repeat_average[k] > repeat_deviation)) begin
      repeat_deviation = repeat_average[k] > repeat_mean ? repeat_average[k] - repeat_mean :
          repeat_mean - repeat_average[k];
      repeat_deviation_phase = k;
    end
  end
endtask

function automatic real repeat_band();
  return repeat_active == 2 ? RepeatBandTwo : RepeatBand;
endfunction

function automatic string repeat_averages();
  string text;
  text = "";
  for (int k = 0; k < NumPhases; k++)
    text = repeat_driven[k] ? {text, $sformatf(" %.2f", repeat_average[k])} : {text, " off"};
  return text;
endfunction

// Repetitive load steps between +LOW and +HIGH
// +HIGH_CLOCKS and +LOW_CLOCKS set the two parts of a period (192 each, so
// 1 MHz), +START_OFFSET places the first rise that many clocks after a rise
// of phase 0, and +CHECK_FAST=1 fails every rise without a fast-mode start
// within 250 ns. +PHASES sets the populated count (eight by default, with
// phase management left on). Without it the missed rises and the periods with more than
// one STEP or RELEASE are figures only. The per-phase level is taken at its
// reset value, because a read before the steps would move them.
task automatic test_repetitive_load();
  /*verilator no_inline_task*/
  bit fast_on;
  bit check_fast;
  int vid;
  int periods;
  int lead_cycles;
  int high_clocks;
  int low_clocks;
  int start_offset;
  int phases;
  real low_amps;
  real high_amps;
  real mean;
  logic [15:0] status;
  string fast_word;
  string what;
  int file;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("PERIODS=%d", periods)) periods = 300;
  if (!$value$plusargs("LEAD=%d", lead_cycles)) lead_cycles = RepeatLead;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = 20.0;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = 60.0;
  if (!$value$plusargs("HIGH_CLOCKS=%d", high_clocks)) high_clocks = RepeatHalfClocks;
  if (!$value$plusargs("LOW_CLOCKS=%d", low_clocks)) low_clocks = RepeatHalfClocks;
  if (!$value$plusargs("START_OFFSET=%d", start_offset)) start_offset = -1;
  if (!$value$plusargs("FAST=%d", fast_on)) fast_on = 1'b1;
  if (!$value$plusargs("CHECK_FAST=%d", check_fast)) check_fast = 1'b0;
  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  fast_word = "off";
  if (fast_on) fast_word = "on";
  what = $sformatf("%0d periods of %0d+%0d clocks, %.0f and %.0f A at VID %0d, %0d phases, fast mode %s",
                   periods, high_clocks, low_clocks, low_amps, high_amps, vid, phases, fast_word);

  begin_test(SoftStartClocks + 600 * ClocksPerUs + lead_cycles * ClocksPerCycle +
             longint'(periods) * (high_clocks + low_clocks));
  prepare_repetitive(vid, low_amps, fast_on, lead_cycles, phases);
  if (start_offset >= 0) align_to_phase0(start_offset);

  sample_watch_peak = 0;
  sample_watch_phase = 0;
  sample_watch_on = 1'b1;
  run_load_periods(low_amps, high_amps, high_clocks, low_clocks, periods);
  sample_watch_on = 1'b0;
  reg_read(AddrFaultStatus, status);

  note($sformatf("%s, start offset %0d: %0d periods run, %0d STEP and %0d RELEASE entries", what,
                 start_offset, repeat_done, repeat_steps, repeat_releases));
  note($sformatf("%0d rises without a fast-mode start within 250 ns, latest start %.1f ns, %0d periods with more than one STEP or RELEASE",
                 repeat_missed, repeat_detect_worst, repeat_chatter));
  note($sformatf("error from %.1f to %.1f mV, peak surplus %.1f A in the first 10 periods, %.1f A in the last 10",
                 repeat_low_error * 1e3, repeat_high_error * 1e3, repeat_first_surplus,
                 repeat_last_surplus));
  note($sformatf("largest current sample %0d on phase %0d (per-phase level %0d), FAULT_STATUS 0x%04h",
                 sample_watch_peak, sample_watch_phase, oc_phase_level_read, status));
  note($sformatf("phase averages over the last %0d periods:%s, mean %.2f A", RepeatAveragePeriods,
                 repeat_averages(), repeat_mean));
  note($sformatf("worst phase deviation %.2f A on phase %0d of %0d driven (band %.0f A)",
                 repeat_deviation, repeat_deviation_phase, repeat_active, repeat_band()));
  if (repeat_faulted)
    note($sformatf("first fault in load period %0d of %0d", repeat_done + 1, periods));
  else if (fault === 1'b1)
    note($sformatf("first fault after the last of %0d load periods", periods));
  file = $fopen({out_dir, "/repetitive_load.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "vid %0d low_a %.1f high_a %.1f high_clocks %0d low_clocks %0d periods %0d fast %0d start_offset %0d phases %0d",
              vid, low_amps, high_amps, high_clocks, low_clocks, periods, fast_on, start_offset,
              phases);
    $fdisplay(file, "sample_peak %0d phase %0d fault_status 0x%04h", sample_watch_peak,
              sample_watch_phase, status);
    $fdisplay(file, "error_mv %.1f %.1f", repeat_low_error * 1e3, repeat_high_error * 1e3);
    $fdisplay(file, "deviation_a %.2f phase %0d driven %0d", repeat_deviation,
              repeat_deviation_phase, repeat_active);
    $fdisplay(file, "averages%s", repeat_averages());
    $fdisplay(file, "done %0d steps %0d releases %0d missed %0d chatter %0d latest_start_ns %.1f",
              repeat_done, repeat_steps, repeat_releases, repeat_missed, repeat_chatter,
              repeat_detect_worst);
    $fclose(file);
  end

  check(!repeat_faulted && fault === 1'b0, "fault during repetitive steps");
  check(status == 16'h0000, $sformatf("FAULT_STATUS 0x%04h after the steps", status));
  check(sample_watch_peak < oc_phase_level_read, $sformatf(
        "phase %0d current sample %0d reaches the per-phase OC level %0d", sample_watch_phase,
        sample_watch_peak, oc_phase_level_read));
  if (repeat_done == periods) check(repeat_active > 0, "no phase driven through the last periods");
  check(repeat_deviation <= repeat_band(), $sformatf(
        "phase %0d averages %.2f A against a mean of %.2f A over the last %0d periods (band %.0f A)",
        repeat_deviation_phase, repeat_average[repeat_deviation_phase], repeat_mean,
        RepeatAveragePeriods, repeat_band()));
  if (check_fast)
    check(repeat_missed == 0, $sformatf("%0d of %0d rises without a fast-mode start within 250 ns",
                                        repeat_missed, periods));
  settle_output(200, "after the steps", mean);
endtask

function automatic int sweep_clocks(input int period_ns);
  return (period_ns * ClocksPerUs + 500) / 1000;
endfunction

// Period sweep from +FROM_NS to +TO_NS (0.5 to 2.7 us) in steps of
// +STEP_NS, 60 periods each, half at +HIGH and half at +LOW
// Every period value follows the one before without a pause. A latched
// cause or a current sample at the per-phase level fails the test. The
// phase deviation, taken over the last 50 periods of each value, the error
// range and the fast-mode counts are figures, unless +CHECK_EACH=1, which
// holds every value to the band of the repetitive_load rows and, with fast
// mode on, every rise to a fast-mode start within 250 ns. After a fault we
// drop the load, toggle en_i and bring the rail back up, so that the later
// values are still run.
task automatic test_repetitive_sweep();
  /*verilator no_inline_task*/
  bit fast_on;
  bit check_each;
  int vid;
  int from_ns;
  int to_ns;
  int step_ns;
  int period_clocks;
  int high_clocks;
  int values;
  longint unsigned total_clocks;
  real low_amps;
  real high_amps;
  real mean;
  real worst_deviation;
  real worst_start;
  int worst_sample;
  int period_ns;
  int missed;
  int first_fault_ns;
  int first_fault_period;
  logic [15:0] first_fault_status;
  logic [15:0] status;
  int restarts;
  int file;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = 20.0;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = 60.0;
  if (!$value$plusargs("FROM_NS=%d", from_ns)) from_ns = RepeatSweepFromNs;
  if (!$value$plusargs("TO_NS=%d", to_ns)) to_ns = RepeatSweepToNs;
  if (!$value$plusargs("STEP_NS=%d", step_ns)) step_ns = RepeatSweepStepNs;
  if (!$value$plusargs("FAST=%d", fast_on)) fast_on = 1'b1;
  if (!$value$plusargs("CHECK_EACH=%d", check_each)) check_each = 1'b0;
  values = (to_ns - from_ns) / step_ns + 1;
  total_clocks = 0;
  for (int value = 0; value < values; value++)
    total_clocks += RepeatSweepPeriods * sweep_clocks(from_ns + value * step_ns);

  begin_test(total_clocks + (values + 1) * (SoftStartClocks + 600 * ClocksPerUs +
                                            RepeatLead * ClocksPerCycle));
  prepare_repetitive(vid, low_amps, fast_on, RepeatLead, CfgDefault.dpwm.populated);
  file = $fopen({out_dir, "/repetitive_sweep.txt"}, "w");
  if (file != 0)
    $fdisplay(file, "vid %0d low_a %.1f high_a %.1f periods %0d fast %0d", vid, low_amps,
              high_amps, RepeatSweepPeriods, fast_on);

  worst_deviation = 0.0;
  worst_start = 0.0;
  worst_sample = 0;
  missed = 0;
  first_fault_ns = -1;
  first_fault_period = 0;
  first_fault_status = '0;
  restarts = 0;
  for (int value = 0; value < values; value++) begin
    period_ns = from_ns + value * step_ns;
    period_clocks = sweep_clocks(period_ns);
    high_clocks = period_clocks / 2;
    sample_watch_peak = 0;
    sample_watch_phase = 0;
    sample_watch_on = 1'b1;
    run_load_periods(low_amps, high_amps, high_clocks, period_clocks - high_clocks,
                     RepeatSweepPeriods);
    sample_watch_on = 1'b0;
    if (repeat_deviation > worst_deviation) worst_deviation = repeat_deviation;
    if (repeat_detect_worst > worst_start) worst_start = repeat_detect_worst;
    if (sample_watch_peak > worst_sample) worst_sample = sample_watch_peak;
    missed += repeat_missed;

    note($sformatf("%0d ns (%0d+%0d clocks): error %.1f to %.1f mV, deviation %.2f A on phase %0d of %0d, sample %0d on phase %0d, %0d STEP, %0d RELEASE, %0d missed, latest start %.1f ns, %0d chatter",
                   period_ns, high_clocks, period_clocks - high_clocks, repeat_low_error * 1e3,
                   repeat_high_error * 1e3, repeat_deviation, repeat_deviation_phase,
                   repeat_active, sample_watch_peak, sample_watch_phase, repeat_steps,
                   repeat_releases, repeat_missed, repeat_detect_worst, repeat_chatter));
    if (file != 0)
      $fdisplay(file, "period_ns %0d high %0d low %0d error_mv %.1f %.1f deviation_a %.2f phase %0d driven %0d sample_peak %0d steps %0d releases %0d missed %0d latest_start_ns %.1f chatter %0d",
                period_ns, high_clocks, period_clocks - high_clocks, repeat_low_error * 1e3,
                repeat_high_error * 1e3, repeat_deviation, repeat_deviation_phase, repeat_active,
                sample_watch_peak, repeat_steps, repeat_releases, repeat_missed,
                repeat_detect_worst, repeat_chatter);

    check(!repeat_faulted && fault === 1'b0, $sformatf("fault at a period of %0d ns", period_ns));
    check(sample_watch_peak < oc_phase_level_read, $sformatf(
          "period of %0d ns: phase %0d current sample %0d reaches the per-phase OC level %0d",
          period_ns, sample_watch_phase, sample_watch_peak, oc_phase_level_read));
    if (check_each) begin
      check(repeat_deviation <= repeat_band(), $sformatf(
            "period of %0d ns: phase %0d averages %.2f A against a mean of %.2f A over the last %0d periods (band %.0f A)",
            period_ns, repeat_deviation_phase, repeat_average[repeat_deviation_phase],
            repeat_mean, RepeatAveragePeriods, repeat_band()));
      if (fast_on)
        check(repeat_missed == 0, $sformatf(
              "period of %0d ns: %0d of %0d rises without a fast-mode start within 250 ns",
              period_ns, repeat_missed, repeat_done + (repeat_faulted ? 1 : 0)));
    end

    if (fault === 1'b1) begin
      restarts++;
      reg_read(AddrFaultStatus, status);
      note($sformatf("period of %0d ns: FAULT_STATUS 0x%04h after %0d of %0d load periods, rail restarted",
                     period_ns, status, repeat_done + 1, RepeatSweepPeriods));
      if (first_fault_ns < 0) begin
        first_fault_ns = period_ns;
        first_fault_period = repeat_done + 1;
        first_fault_status = status;
      end
      u_plant.set_load(0.0);
      set_enable(1'b0);
      wait_us(RepeatRestartUs);
      prepare_repetitive(vid, low_amps, fast_on, RepeatLead, CfgDefault.dpwm.populated);
    end
  end
  if (file != 0) $fclose(file);

  reg_read(AddrFaultStatus, status);
  if (fast_on)
    note($sformatf("worst phase deviation of the sweep %.2f A, largest sample %0d, %0d rises without a fast-mode start within 250 ns, latest start %.1f ns",
                   worst_deviation, worst_sample, missed, worst_start));
  else
    note($sformatf("worst phase deviation of the sweep %.2f A, largest sample %0d, fast mode off",
                   worst_deviation, worst_sample));
  if (first_fault_ns >= 0)
    note($sformatf("first fault at %0d ns in load period %0d, FAULT_STATUS 0x%04h, %0d restarts",
                   first_fault_ns, first_fault_period, first_fault_status, restarts));
  note($sformatf("%0d restarts, FAULT_STATUS 0x%04h at the end", restarts, status));
  check(status == 16'h0000, $sformatf("FAULT_STATUS 0x%04h after the sweep", status));
  settle_output(200, "after the sweep", mean);
endtask
