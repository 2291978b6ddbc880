// Fast-response tests of tb_top: load steps, slews, targets 3 and 4

localparam real StepSlew = 400.0;
localparam real ReleaseSlew = 40.0;
localparam real DetectLimitNs = 250.0;
localparam int DetectLimitClocks = 96;
localparam real UndershootCutMin = 0.35;
localparam real ClockNs = 2.604;
localparam int StepWindowClocks = 20 * ClocksPerUs;
localparam int SettleTolerance = 2;
localparam int MaxSlewVid = 1920;
localparam int MinSlewVid = 960;
localparam int ShedDwellCycles = 16;
localparam real RatedPerPhase = 15.0;

// Observation points of the transient path
fast_status_t fast_status;
logic fast_armed;
logic detect_sample_valid;
logic detect_step_event;
logic detect_release_event;

assign fast_status = u_dut.u_fast_seq.status_o;
assign fast_armed = u_dut.u_fast_seq.armed_i;
assign detect_sample_valid = u_dut.u_step_detector.sample_valid_o;
assign detect_step_event = u_dut.u_step_detector.sample_o.step_event;
assign detect_release_event = u_dut.u_step_detector.sample_o.release_event;

// Settings through the I2C BFM
task automatic set_fast_enable(input bit on);
  /*verilator no_inline_task*/
  reg_write(AddrFastEnable, 16'(on));
endtask

task automatic set_populated(input int phases);
  /*verilator no_inline_task*/
  reg_write(AddrDpwmPopulated, 16'(phases));
  u_monitor.populated = phases;
endtask

task automatic set_phase_management(input bit on);
  /*verilator no_inline_task*/
  reg_write(AddrPhEnable, 16'(on));
endtask

task automatic set_phase_dwell(input int cycles);
  /*verilator no_inline_task*/
  reg_write(AddrPhDwell, 16'(cycles));
endtask

task automatic wait_active_count(input int count, input real limit_us, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned limit;
  limit = clock_count + longint'(limit_us * ClocksPerUs);
  while (int'(u_dut.u_dpwm.active_count_i) != count && clock_count < limit) @(negedge clk);
  ok = int'(u_dut.u_dpwm.active_count_i) == count;
endtask

// Fewest active phases the phase manager may leave
task automatic set_min_active(input int phases);
  /*verilator no_inline_task*/
  reg_write(AddrPhMinActive, 16'(phases));
endtask

// Short dwell and drop time-out, so the rail sheds to its floor within a few
// hundred microseconds at light load
task automatic shed_phases(input string what, input int phases = CfgDefault.phase.min_active);
  /*verilator no_inline_task*/
  bit ok;
  logic [NumPhases-1:0] mask;
  mask = (NumPhases'(1) << phases) - 1;
  reg_write(AddrPhDropTimeout, 16'(ShedDwellCycles));
  set_phase_dwell(ShedDwellCycles);
  wait_active_count(phases, 2000, ok);
  check(ok, $sformatf("%s: rail did not shed to %0d phases", what, phases));
  set_phase_dwell(CfgDefault.phase.dwell_cycles);
  wait_us(20);
  check(pwm_oe === mask, $sformatf("%s: %0d phases active but drive enables %b", what, phases,
                                   pwm_oe));
endtask

task automatic enable_load_line();
  /*verilator no_inline_task*/
  logic [15:0] value;
  reg_read(AddrLlConfig, value);
  reg_write(AddrLlConfig, value | 16'h0001);
endtask

// VID write, then wait until the reference has stopped moving
// The reference is VID minus the AVP offset, so we wait for vref_o to hold
// still rather than for the VID code itself. At the full slew rate it moves
// once every 12 clocks.
localparam int VrefStillClocks = 128;

task automatic move_vid(input int code, input bit wait_arrival = 1'b1);
  /*verilator no_inline_task*/
  longint unsigned limit;
  longint unsigned still;
  int last;
  reg_write(AddrVid, 16'(code));
  if (!wait_arrival) return;
  limit = clock_count + 200 * ClocksPerUs;
  still = 0;
  last  = int'(vref);
  while (still < VrefStillClocks && clock_count < limit) begin
    @(negedge clk);
    if (int'(vref) == last) still++;
    else still = 0;
    last = int'(vref);
  end
  check(still >= VrefStillClocks, $sformatf("vref_o still moving 200 us after VID %0d", code));
endtask

// Event watch
// Every counter here runs in every test. A STEP is seen at the pins as every
// populated phase high in one clock, timed at the posedge that ends it, which
// is also how the plant times the start of a load step.
longint unsigned step_events = 0;
longint unsigned release_events = 0;
longint unsigned step_entries = 0;
longint unsigned release_entries = 0;
longint unsigned pins_fast_rises = 0;
longint unsigned armed_samples = 0;
realtime pins_fast_rise_time = 0;
bit log_events = 1'b0;
string event_name[2] = '{"release", "step"};
fast_mode_e watch_mode_q = MODE_LINEAR;
bit watch_pins_fast_q = 1'b0;

function automatic logic [NumPhases-1:0] populated_mask();
  if (u_monitor.populated >= NumPhases) return '1;
  return (NumPhases'(1) << u_monitor.populated) - 1;
endfunction

always @(posedge clk) begin
  logic [NumPhases-1:0] mask;
  bit pins_fast;

  if (!rst_n) begin
    watch_mode_q = MODE_LINEAR;
    watch_pins_fast_q = 1'b0;
  end else begin
    mask = populated_mask();
    pins_fast = u_monitor.populated > 1 && (pwm & pwm_oe & mask) === mask;
    if (pins_fast && !watch_pins_fast_q) begin
      pins_fast_rises++;
      pins_fast_rise_time = $realtime;
    end
    watch_pins_fast_q = pins_fast;

    if (fast_mode == MODE_STEP && watch_mode_q != MODE_STEP) step_entries++;
    if (fast_mode == MODE_RELEASE && watch_mode_q != MODE_RELEASE) release_entries++;
    watch_mode_q = fast_mode;

    if (detect_sample_valid === 1'b1) begin
      if (detect_step_event === 1'b1) step_events++;
      if (detect_release_event === 1'b1) release_events++;
      if (log_events && (detect_step_event === 1'b1 || detect_release_event === 1'b1))
        note($sformatf("confirmed %s at vref_o %0d, vout %.2f mV, load %.1f A, %0d active",
                       event_name[detect_step_event === 1'b1], vref,
                       u_plant.vout * 1e3, u_plant.load_source, u_dut.u_dpwm.active_count_i));
    end
    if (raw_valid === 1'b1 && fast_armed === 1'b1) armed_samples++;
  end
end

// Compensator limits written over I2C
// A setting reaches the compensator two clocks after the register request,
// and the request leaves the target in the clock in which SCL starts its
// one stretch of the write. The invariant checker and the exit watch take
// the new limit in that same clock.
int limit_u_min = UMin;
int limit_u_max = UMax;
bit limit_write_armed = 1'b0;
bit limit_write_due = 1'b0;
logic [7:0] limit_write_addr;
int limit_write_value;
longint unsigned limit_write_clock = 0;
fast_mode_e limit_write_mode = MODE_LINEAR;
logic limit_scl_oe_q = 1'b0;

always @(negedge clk) begin
  if (limit_write_due && clock_count == limit_write_clock) begin
    limit_write_mode = fast_mode;
    if (limit_write_addr == AddrCompUMax) begin
      limit_u_max = limit_write_value;
      u_invariants.u_max = limit_write_value;
    end else begin
      limit_u_min = limit_write_value;
      u_invariants.u_min = limit_write_value;
    end
    limit_write_due = 1'b0;
  end
  if (limit_write_armed && scl_oe === 1'b1 && limit_scl_oe_q !== 1'b1) begin
    limit_write_armed = 1'b0;
    limit_write_due = 1'b1;
    limit_write_clock = clock_count + 2;
  end
  limit_scl_oe_q = scl_oe;
end

task automatic arm_limit_write(input logic [7:0] addr, input int value);
  /*verilator no_inline_task*/
  limit_write_addr = addr;
  limit_write_value = value;
  limit_write_armed = 1'b1;
endtask

task automatic write_limit(input logic [7:0] addr, input int value);
  /*verilator no_inline_task*/
  arm_limit_write(addr, value);
  reg_write(addr, 16'(value));
  while (limit_write_armed || limit_write_due) @(negedge clk);
endtask

// Compensator output at every fast-mode exit
// The first update whose entry clock follows a held update, or a hold that
// fell between two entries, is the exit update. Its u must be within 1 LSB
// of the u before it, unless that u lies outside the limits in force, where
// the preload is clamped. This check runs in every top-level test.
bit exit_hold_seen = 1'b0;
bit exit_previous_held = 1'b0;
longint unsigned exit_due[$];
int exit_last_duty = 0;
longint unsigned exits_checked = 0;
longint unsigned exits_exempt = 0;
int exit_largest_step = 0;

always @(negedge clk) begin
  int step;

  if (!rst_n) begin
    exit_hold_seen = 1'b0;
    exit_previous_held = 1'b0;
    exit_due.delete();
    exit_last_duty = 0;
  end else begin
    if (u_dut.u_compensator.hold_i === 1'b1) exit_hold_seen = 1'b1;
    if (u_dut.u_compensator.x_valid_i === 1'b1) begin
      if (u_dut.u_compensator.run_i === 1'b1 && u_dut.u_compensator.hold_i === 1'b0 &&
          (exit_hold_seen || exit_previous_held))
        exit_due.push_back(clock_count + CompLatency);
      exit_previous_held = u_dut.u_compensator.run_i === 1'b1 &&
                           u_dut.u_compensator.hold_i === 1'b1;
      exit_hold_seen = 1'b0;
    end
    if (duty_valid === 1'b1) begin
      if (exit_due.size() > 0 && exit_due[0] <= clock_count) begin
        check(exit_due[0] == clock_count, $sformatf(
              "exit update not answered %0d clocks after its entry", CompLatency));
        void'(exit_due.pop_front());
        step = int'(duty) - exit_last_duty;
        if (step < 0) step = -step;
        if (exit_last_duty < limit_u_min || exit_last_duty > limit_u_max) begin
          exits_exempt++;
        end else begin
          exits_checked++;
          if (step > exit_largest_step) exit_largest_step = step;
          check(step <= 1, $sformatf(
                "u moved by %0d LSB at a fast-mode exit (%0d to %0d)", step, exit_last_duty, duty));
        end
      end
      exit_last_duty = int'(duty);
    end
  end
end

// Wait until the mean output of one carrier period sits within a few LSB of the
// setpoint, then return that mean. A latched fault ends the wait, and the
// caller sees it on fault_o.
task automatic settle_output(input real limit_us, input string what, output real mean);
  /*verilator no_inline_task*/
  longint unsigned limit;
  real sum;
  limit = clock_count + longint'(limit_us * ClocksPerUs);
  do begin
    sum = 0.0;
    repeat (ClocksPerCycle) begin
      @(negedge clk);
      sum += u_plant.vout - setpoint();
    end
    mean = sum / ClocksPerCycle;
  end while ((mean > SettleTolerance * AdcLsb || mean < -SettleTolerance * AdcLsb) &&
             clock_count < limit && fault !== 1'b1);
  if (fault !== 1'b1)
    check(mean <= SettleTolerance * AdcLsb && mean >= -SettleTolerance * AdcLsb, $sformatf(
          "%s: output not settled within %.0f us (mean error %.2f mV)", what, limit_us, mean * 1e3));
  mean = mean + setpoint();
endtask

// Place the next clock at a given distance after an ADC conversion
task automatic align_to_sample(input int position);
  /*verilator no_inline_task*/
  do @(negedge clk);
  while ((u_adc.clock_count + SampleSpacing - u_adc.strobe_phase) % SampleSpacing != position);
endtask

// Clocks from the first clock of the latest load step to the latest STEP at the pins
function automatic real detect_ns_since_step();
  return (pins_fast_rise_time - u_plant.step_start_time) / (2 * HalfPeriodPs) * ClockNs;
endfunction

// One load step up and back down
// The step starts a random number of samples into the carrier period and then
// position clocks after a conversion. The figures are the time from the first
// clock of the ramp to every populated phase high at the pins (-1 when never)
// and the peak undershoot against the mean output of the period before it.
// A fault ends the case at once, and the undershoot is then the one seen
// before the fault. The load returns at 40 A/us by default, slow enough not
// to trigger a release, because an 80 A release at full speed meets the OV
// level at 0.6 V.
typedef struct {
  real amps;
  int position;
  real detect_ns;
  real undershoot_mv;
  int entries;
  int step_clocks;
  real peak_phase;
  real peak_total;
  int tristate_clocks;
  int sample_peak;
  int sample_phase;
  bit faulted;
  fault_cause_t first_cause;
} step_result_t;

// Largest current sample at the pins while a step case runs
bit sample_watch_on = 1'b0;
int sample_watch_peak = 0;
int sample_watch_phase = 0;

always @(negedge clk) begin
  if (sample_watch_on && rst_n) begin
    for (int k = 0; k < NumPhases; k++) begin
      if (isense_valid[k] === 1'b1 && int'(isense_data[k]) > sample_watch_peak) begin
        sample_watch_peak = int'(isense_data[k]);
        sample_watch_phase = k;
      end
    end
  end
end

task automatic end_sample_watch(inout step_result_t result);
  /*verilator no_inline_task*/
  sample_watch_on = 1'b0;
  result.sample_peak = sample_watch_peak;
  result.sample_phase = sample_watch_phase;
endtask

// Per-phase overcurrent level in force, read through the pins
int oc_phase_level_read = CfgDefault.prot.oc_phase_level;

task automatic read_oc_phase_level();
  /*verilator no_inline_task*/
  logic [15:0] value;
  reg_read(AddrOcPhase, value);
  oc_phase_level_read = int'(value[7:0]);
endtask

// With fast mode on no sample of a rated step and its recovery may reach the
// per-phase level, so a recovery never spends any of the debounce
task automatic check_sample_peak(input step_result_t result, input string what);
  /*verilator no_inline_task*/
  check(result.sample_peak < oc_phase_level_read, $sformatf(
        "%s: phase %0d current sample %0d (%.3f A) reaches the per-phase OC level %0d", what,
        result.sample_phase, result.sample_peak, result.sample_peak * 0.125,
        oc_phase_level_read));
endtask

// Largest sample of a list of cases, to the log and to step_worst.txt
task automatic note_sample_peak(input step_result_t results[$], input string pass,
                                input int file);
  /*verilator no_inline_task*/
  int worst;
  if (results.size() == 0) return;
  worst = 0;
  foreach (results[i]) if (results[i].sample_peak > results[worst].sample_peak) worst = i;
  note($sformatf(
       "largest current sample, fast %s: %0d (%.3f A) on phase %0d, %.0f A step at position %0d, per-phase OC level %0d",
       pass, results[worst].sample_peak, results[worst].sample_peak * 0.125,
       results[worst].sample_phase, results[worst].amps, results[worst].position,
       oc_phase_level_read));
  if (file != 0) $fdisplay(file, "sample_peak_%s_code %0d", pass, results[worst].sample_peak);
endtask

task automatic run_step_case(input real base, input real amps, input int position,
                             output step_result_t result, input real release_slew = ReleaseSlew);
  /*verilator no_inline_task*/
  real baseline;
  real v_min;
  real ignored;
  logic [NumPhases-1:0] mask;
  longint unsigned rises;
  longint unsigned entries;

  result.amps = amps;
  result.position = position;
  result.detect_ns = -1.0;
  result.step_clocks = 0;
  result.peak_phase = 0.0;
  result.peak_total = 0.0;
  result.tristate_clocks = 0;
  result.sample_peak = 0;
  result.sample_phase = 0;
  result.faulted = 1'b0;
  result.first_cause = '0;
  settle_output(200, $sformatf("before the %.0f A step", amps), baseline);

  wait_clocks(random_range(ClocksPerCycle / SampleSpacing - 1) * SampleSpacing);
  align_to_sample(position);
  mask    = populated_mask();
  rises   = pins_fast_rises;
  entries = step_entries;
  sample_watch_peak = 0;
  sample_watch_phase = 0;
  sample_watch_on = 1'b1;
  u_plant.step_load(base + amps, StepSlew);
  v_min = baseline;
  repeat (StepWindowClocks) begin
    @(negedge clk);
    if (u_plant.i_total > result.peak_total) result.peak_total = u_plant.i_total;
    for (int k = 0; k < NumPhases; k++)
      if (u_plant.il[k] > result.peak_phase) result.peak_phase = u_plant.il[k];
    if (fault === 1'b1) begin
      result.faulted = 1'b1;
      result.first_cause = prot_status.first;
      break;
    end
    if (u_plant.vout < v_min) v_min = u_plant.vout;
    if (fast_mode == MODE_STEP) result.step_clocks++;
    if (result.detect_ns < 0.0 && pins_fast_rises != rises) result.detect_ns = detect_ns_since_step();
    if (result.detect_ns >= 0.0 && (pwm_oe & mask) !== mask) result.tristate_clocks++;
  end
  result.undershoot_mv = (baseline - v_min) * 1e3;
  result.entries = int'(step_entries - entries);
  if (result.faulted) begin
    end_sample_watch(result);
    u_plant.set_load(base);
    return;
  end

  settle_output(200, $sformatf("after the %.0f A step", amps), baseline);
  if (fault !== 1'b1) begin
    u_plant.step_load(base, release_slew);
    wait_clocks(StepWindowClocks);
  end
  if (fault !== 1'b1) settle_output(200, $sformatf("after the %.0f A release", amps), ignored);
  end_sample_watch(result);

  // A fault in the recovery or on the way back counts for the case too
  if (fault === 1'b1) begin
    result.faulted = 1'b1;
    result.first_cause = prot_status.first;
    u_plant.set_load(base);
  end
endtask

// Table of step results, to the log and to a file in the test folder
// Each case also gets a line of its own with the peak currents of the
// recovery, with fast mode on and off, because those set the overcurrent
// levels. A run without fast mode that ended in a fault is marked uv, oc or
// ft (any other cause), and its undershoot is the lower bound described at
// judge_baseline_fault.
task automatic print_step_table(input string title, input step_result_t with_fast[$],
                                input step_result_t without_fast[$], input string file_name);
  /*verilator no_inline_task*/
  int file;
  string line;
  string mark;
  real cut;
  step_result_t off;

  file = $fopen({out_dir, "/", file_name}, "w");
  note(title);
  line = {"  amps  pos  detect_ns  entries  step_clocks  under_on_mv  under_off_mv    cut_%",
          "  phase_on_a  total_on_a  phase_off_a  total_off_a  sample_on  sample_off"};
  $display("%s", line);
  if (file != 0) $fdisplay(file, "# %s\n#%s", title, line);
  foreach (with_fast[i]) begin
    cut = -1.0;
    mark = "  ";
    off.undershoot_mv = -1.0;
    off.peak_phase = -1.0;
    off.peak_total = -1.0;
    off.sample_peak = -1;
    off.faulted = 1'b0;
    if (i < without_fast.size()) off = without_fast[i];
    if (off.undershoot_mv > 0.0) cut = 100.0 * (1.0 - with_fast[i].undershoot_mv / off.undershoot_mv);
    if (off.faulted)
      mark = off.first_cause.uv ? "uv" : (off.first_cause.oc_total || off.first_cause.oc_phase) ? "oc" : "ft";
    line = $sformatf(
        "  %4.0f  %3d  %9.1f  %7d  %11d  %11.2f  %10.2f%s  %7.1f  %10.1f  %10.1f  %11.1f  %11.1f  %9d  %10d",
        with_fast[i].amps,
        with_fast[i].position,
        with_fast[i].detect_ns,
        with_fast[i].entries,
        with_fast[i].step_clocks,
        with_fast[i].undershoot_mv,
        off.undershoot_mv,
        mark,
        cut,
        with_fast[i].peak_phase,
        with_fast[i].peak_total,
        off.peak_phase,
        off.peak_total,
        with_fast[i].sample_peak,
        off.sample_peak
    );
    $display("%s", line);
    if (file != 0) $fdisplay(file, "%s", line);
  end
  if (file != 0) $fclose(file);

  foreach (with_fast[i]) begin
    line = $sformatf("peak current, %.0f A step at position %0d: fast on %.1f A per phase, %.1f A total",
                     with_fast[i].amps, with_fast[i].position, with_fast[i].peak_phase,
                     with_fast[i].peak_total);
    if (i < without_fast.size())
      line = {line, $sformatf(", fast off %.1f A per phase, %.1f A total",
                              without_fast[i].peak_phase, without_fast[i].peak_total)};
    note(line);
  end
endtask

// Clear by en low and restart, with a soft start long enough for any VID
localparam longint unsigned SoftStartMaxClocks =
    (longint'(MaxSlewVid) << 16) / CfgDefault.ref_gen.soft_start_rate + 40_000;

// An OV clear needs the output to fall, so at least 2 A of load is applied
// until the fault has cleared.
localparam real ClearLoad = 2.0;

task automatic restart_after_fault(input string what);
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned limit;
  real load;
  fault_expected = 1'b1;
  load = u_plant.load_goal;
  if (load < ClearLoad) u_plant.set_load(ClearLoad);
  set_enable(1'b0);
  limit = clock_count + 400 * ClocksPerUs;
  while (fault === 1'b1 && clock_count < limit) @(negedge clk);
  check(fault === 1'b0, $sformatf("%s: fault not cleared 400 us after en fell", what));
  u_plant.set_load(load);
  wait_clocks(4);
  fault_expected = 1'b0;
  set_enable(1'b1);
  wait_pgood(SoftStartMaxClocks, ok);
  check(ok, $sformatf("%s: rail did not restart", what));
endtask

// A fault in a step case fails the test, and the rail restarts so that the
// remaining cases still give their figures. The settings written over I2C
// survive the restart.
localparam int MaxRecoveries = 3;

task automatic recover_from_fault(input step_result_t result, inout int recoveries);
  /*verilator no_inline_task*/
  fail($sformatf("%.0f A step at position %0d: fault %b (adc_lost uv ov oc_total oc_phase)",
                 result.amps, result.position, result.first_cause));
  recoveries++;
  if (recoveries > MaxRecoveries) return;
  restart_after_fault("recovery after a step case");
endtask

// Without fast mode a step can pull the output past the UV level or trip
// an overcurrent. The undershoot seen up to the fault is then a lower bound
// of the baseline, so the cut against it errs low. A UV trip raises it to
// the UV level, the least the output must have reached. The rail restarts
// for the next case.
task automatic judge_baseline_fault(inout step_result_t result);
  /*verilator no_inline_task*/
  real uv_mv;
  uv_mv = UvLevel * AdcLsb * 1e3;
  if (!result.faulted) return;
  note($sformatf("%.0f A step at position %0d without fast mode: fault %b, undershoot %.1f mV before it",
                 result.amps, result.position, result.first_cause, result.undershoot_mv));
  if (result.first_cause.uv && result.undershoot_mv < uv_mv) begin
    result.undershoot_mv = uv_mv;
    note($sformatf("%.0f A step at position %0d without fast mode tripped UV, baseline undershoot taken as the UV level, %.1f mV",
                   result.amps, result.position, uv_mv));
  end
  restart_after_fault("fault without fast mode");
endtask

// Step amplitudes from +AMPS, a comma-separated list in amperes
function automatic void parse_amps(input string text, inout real amps[$]);
  int start;
  start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > start) amps.push_back(text.substr(start, i - 1).atoreal());
      start = i + 1;
    end
  end
endfunction

// Target 3: load steps at evenly spread positions within a sample period,
// first with fast mode and then with fast.enable at 0
// +PHASES, +VID, +AMPS (list), +POSITIONS (1 to 16), and +FAST_ONLY=1 for
// the run without the I2C setting
task automatic test_step_grid();
  /*verilator no_inline_task*/
  bit ok;
  bit fast_only;
  int phases;
  int vid;
  int position_count;
  string amps_text;
  real base;
  real release_slew;
  real step_amps[$];
  real amps[$];
  int positions[$];
  step_result_t with_fast[$];
  step_result_t without_fast[$];
  step_result_t result;
  int recoveries;
  real worst_detect;
  real worst_cut;
  real worst_phase[2];
  real worst_total[2];
  int worst_detect_case;
  int worst_cut_case;
  real cut;
  int file;

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("FAST_ONLY=%d", fast_only)) fast_only = 1'b0;
  if (!$value$plusargs("RELEASE_SLEW=%f", release_slew)) release_slew = ReleaseSlew;
  if (!$value$plusargs("AMPS=%s", amps_text)) amps_text = "40";
  if (!$value$plusargs("POSITIONS=%d", position_count)) position_count = SampleSpacing;
  parse_amps(amps_text, step_amps);
  check(step_amps.size() > 0 && position_count >= 1 && position_count <= SampleSpacing,
        $sformatf("bad case list: +AMPS=%s +POSITIONS=%0d", amps_text, position_count));

  // Without register writes the phase manager stays on, and 60 A keeps all
  // eight phases active. Otherwise 2 A, which also lets the output decay
  // after an overvoltage, or less where the step would pass the rated
  // current.
  base = fast_only ? 60.0 : 2.0;
  foreach (step_amps[a])
    if (!fast_only && base + step_amps[a] > RatedPerPhase * phases)
      base = smaller(base, larger(0.0, RatedPerPhase * phases - step_amps[a]));
  recoveries = 0;
  foreach (step_amps[a])
    for (int p = 0; p < position_count; p++) begin
      amps.push_back(step_amps[a]);
      positions.push_back((p + 1) * (SampleSpacing / position_count) - 1);
    end

  begin_test((MaxRecoveries + 2 + (fast_only ? 0 : amps.size())) * SoftStartMaxClocks +
             (fast_only ? 1 : 2) * amps.size() * 110 * ClocksPerUs + 300 * ClocksPerUs);
  u_plant.set_load(base);
  if (!fast_only) set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (vid != BootVid) move_vid(vid);
  read_oc_phase_level();
  wait_us(50);
  note($sformatf("%0d phases at VID %0d, %0d cases", phases, vid, amps.size()));

  foreach (amps[i]) begin
    run_step_case(base, amps[i], positions[i], result, release_slew);
    with_fast.push_back(result);
    check_sample_peak(result, $sformatf("%.0f A step at position %0d", amps[i], positions[i]));
    if (result.faulted) recover_from_fault(result, recoveries);
    if (recoveries > MaxRecoveries) break;
    check(result.detect_ns >= 0.0, $sformatf(
          "%.0f A step at position %0d: fast mode never seen at the pins", amps[i], positions[i]));
    check(result.detect_ns <= DetectLimitNs, $sformatf(
          "%.0f A step at position %0d: fast mode %.1f ns after the ramp start",
          amps[i], positions[i], result.detect_ns));
    if (amps[i] == 40.0)
      check(result.entries == 1, $sformatf(
            "40 A step at position %0d: %0d STEP entries", positions[i], result.entries));
  end

  if (!fast_only && recoveries <= MaxRecoveries) begin
    set_fast_enable(1'b0);
    foreach (amps[i]) begin
      fault_expected = 1'b1;
      overcurrent_expected = 1'b1;
      run_step_case(base, amps[i], positions[i], result, release_slew);
      judge_baseline_fault(result);
      fault_expected = 1'b0;
      overcurrent_expected = 1'b0;
      without_fast.push_back(result);
      check(result.detect_ns < 0.0 && result.entries == 0, $sformatf(
            "%.0f A step at position %0d: fast mode with fast.enable at 0", amps[i], positions[i]));
    end
  end

  print_step_table($sformatf("load steps at %0d phases, VID %0d", phases, vid), with_fast,
                   without_fast, "step_grid.txt");

  // Worst cases
  worst_detect = 0.0;
  worst_detect_case = 0;
  worst_cut = 100.0;
  worst_cut_case = 0;
  worst_phase = '{0.0, 0.0};
  worst_total = '{0.0, 0.0};
  foreach (with_fast[i]) begin
    worst_phase[0] = larger(worst_phase[0], with_fast[i].peak_phase);
    worst_total[0] = larger(worst_total[0], with_fast[i].peak_total);
    if (with_fast[i].detect_ns > worst_detect) begin
      worst_detect = with_fast[i].detect_ns;
      worst_detect_case = i;
    end
    if (i < without_fast.size()) begin
      worst_phase[1] = larger(worst_phase[1], without_fast[i].peak_phase);
      worst_total[1] = larger(worst_total[1], without_fast[i].peak_total);
      cut = 100.0 * (1.0 - with_fast[i].undershoot_mv / without_fast[i].undershoot_mv);
      if (cut < worst_cut) begin
        worst_cut = cut;
        worst_cut_case = i;
      end
      check(cut >= 100.0 * UndershootCutMin, $sformatf(
            "%.0f A step at position %0d: undershoot %.2f mV with fast mode, %.2f mV without (cut %.1f %%)",
            amps[i], positions[i], with_fast[i].undershoot_mv, without_fast[i].undershoot_mv, cut));
    end
  end
  note($sformatf("worst detection %.1f ns (%.0f A, position %0d)", worst_detect,
                 amps[worst_detect_case], positions[worst_detect_case]));
  check(fast_only || without_fast.size() == with_fast.size(),
        "cases without fast mode not run after the faults");
  if (without_fast.size() > 0)
    note($sformatf("worst undershoot cut %.1f %% (%.0f A, position %0d: %.2f mV against %.2f mV)",
                   worst_cut, amps[worst_cut_case], positions[worst_cut_case],
                   with_fast[worst_cut_case].undershoot_mv,
                   without_fast[worst_cut_case].undershoot_mv));
  note($sformatf("peak current over all cases: fast on %.1f A per phase, %.1f A total", worst_phase[0],
                 worst_total[0]));
  if (without_fast.size() > 0)
    note($sformatf("peak current over all cases: fast off %.1f A per phase, %.1f A total",
                   worst_phase[1], worst_total[1]));
  note($sformatf("%0d fast-mode exits checked, largest u step %0d LSB", exits_checked,
                 exit_largest_step));
  check(exits_checked >= amps.size(), "fewer exit updates checked than steps");

  file = $fopen({out_dir, "/step_worst.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "phases %0d vid %0d", phases, vid);
    $fdisplay(file, "worst_detect_ns %.1f", worst_detect);
    if (!fast_only) $fdisplay(file, "worst_cut_percent %.1f", worst_cut);
    $fdisplay(file, "peak_phase_on_a %.1f", worst_phase[0]);
    $fdisplay(file, "peak_total_on_a %.1f", worst_total[0]);
    if (!fast_only) $fdisplay(file, "peak_phase_off_a %.1f", worst_phase[1]);
    if (!fast_only) $fdisplay(file, "peak_total_off_a %.1f", worst_total[1]);
  end
  note_sample_peak(with_fast, "on", file);
  note_sample_peak(without_fast, "off", file);
  if (file != 0) $fclose(file);
endtask

// Step from shed phases
// A short drop dwell sheds the rail to +ACTIVE phases (the reset floor by
// default) at light load. The dwell goes back to its reset value before the
// step, so no phase that STEP drove may be tri-stated in the 20 us that
// follow. The same cases then run again with fast.enable at 0.
task automatic test_step_from_shed();
  /*verilator no_inline_task*/
  bit ok;
  int active;
  real amps;
  step_result_t with_fast[$];
  step_result_t without_fast[$];
  step_result_t result;
  real cut;
  int positions[3] = '{0, 6, 11};
  string pass_name[2] = '{"on", "off"};

  if (!$value$plusargs("AMPS=%f", amps)) amps = 40.0;
  begin_test(4 * SoftStartClocks + 15000 * ClocksPerUs);
  u_plant.set_load(3.0);
  if ($value$plusargs("ACTIVE=%d", active)) set_min_active(active);
  else active = CfgDefault.phase.min_active;
  start_rail(ok);
  check(ok, "rail did not reach ON");
  read_oc_phase_level();

  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) set_fast_enable(1'b0);
    foreach (positions[i]) begin
      shed_phases("before a step at 3 A", active);
      note($sformatf("%0d active phases, fast mode %s, %.0f A step at position %0d", active,
                     pass_name[pass], amps, positions[i]));
      if (pass == 1) begin
        fault_expected = 1'b1;
        overcurrent_expected = 1'b1;
      end
      run_step_case(3.0, amps, positions[i], result);
      if (pass == 0) begin
        with_fast.push_back(result);
        check_sample_peak(result, $sformatf("step from shed phases at position %0d",
                                            result.position));
        check(result.detect_ns >= 0.0 && result.detect_ns <= DetectLimitNs, $sformatf(
              "step from shed phases at position %0d: fast mode at %.1f ns", result.position,
              result.detect_ns));
        check(result.tristate_clocks == 0, $sformatf(
              "step from shed phases at position %0d: a phase driven in STEP was tri-stated for %0d clocks",
              result.position, result.tristate_clocks));
        check(!result.faulted, $sformatf(
              "%.0f A step at position %0d from shed phases: fault %b (adc_lost uv ov oc_total oc_phase)",
              amps, result.position, result.first_cause));
        if (result.faulted) restart_after_fault("recovery after a step from shed phases");
      end else begin
        judge_baseline_fault(result);
        fault_expected = 1'b0;
        overcurrent_expected = 1'b0;
        without_fast.push_back(result);
      end
    end
  end
  print_step_table($sformatf("%.0f A steps from %0d active phases of 8", amps, active), with_fast,
                   without_fast, "step_grid.txt");
  foreach (with_fast[i]) begin
    cut = 100.0 * (1.0 - with_fast[i].undershoot_mv / without_fast[i].undershoot_mv);
    check(cut >= 100.0 * UndershootCutMin, $sformatf(
          "step from shed phases at position %0d: undershoot cut %.1f %%", with_fast[i].position,
          cut));
  end
  note_sample_peak(with_fast, "on", 0);
  note_sample_peak(without_fast, "off", 0);
endtask

// Steady state and a rated load step at one populated count
// Phase management is off, so the active count is the populated count and
// the loop runs at that count throughout. Rated load is 15 A per populated
// phase. The output is judged twice over 1,000 switching cycles, at a
// quarter of rated load and at rated load: the average error of target 2,
// and the spread of the per-cycle means. The spread limit of 10 mV is not a
// target of the requirements. It is about three times the spread at eight
// phases, and a loop that limit-cycles goes well past it.
localparam int SteadyCycles = 1000;
localparam real SpreadLimitLsb = 16.0;

task automatic measure_steady(input string what, output real error_lsb, output real spread_lsb);
  /*verilator no_inline_task*/
  real sum;
  real cycle_sum;
  real cycle_mean;
  real low;
  real high;
  sum = 0.0;
  low = 1.0;
  high = -1.0;
  repeat (SteadyCycles) begin
    cycle_sum = 0.0;
    repeat (ClocksPerCycle) begin
      @(negedge clk);
      cycle_sum += u_plant.vout - setpoint();
    end
    cycle_mean = cycle_sum / ClocksPerCycle;
    sum += cycle_sum;
    low = smaller(low, cycle_mean);
    high = larger(high, cycle_mean);
  end
  error_lsb = sum / (SteadyCycles * ClocksPerCycle) / AdcLsb;
  spread_lsb = (high - low) / AdcLsb;
  note($sformatf("%s: average vout - setpoint %.3f LSB, per-cycle means %.2f to %.2f LSB",
                 what, error_lsb, low / AdcLsb, high / AdcLsb));
  check(error_lsb >= -1.0 && error_lsb <= 1.0, $sformatf(
        "%s: average output error %.3f LSB outside +-1 LSB", what, error_lsb));
  check(spread_lsb <= SpreadLimitLsb, $sformatf(
        "%s: per-cycle means spread over %.2f LSB", what, spread_lsb));
endtask

task automatic test_rated_step();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  int vid;
  real rated;
  real light;
  real mean;
  real v_min;
  real error_lsb[2];
  real spread_lsb[2];
  step_result_t result;
  int file;

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  rated = RatedPerPhase * phases;
  light = 0.25 * rated;
  begin_test(2 * SoftStartMaxClocks + 4 * SteadyCycles * ClocksPerCycle + 1000 * ClocksPerUs);
  u_plant.set_load(light);
  set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  if ($test$plusargs("BALANCE_OFF")) reg_write(AddrBalConfig, 16'(CfgDefault.balance.gain_shift << 4));
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (vid != BootVid) move_vid(vid);
  wait_us(150);
  settle_output(200, $sformatf("at %.2f A", light), mean);
  measure_steady($sformatf("%0d phases at %.2f A", phases, light), error_lsb[0], spread_lsb[0]);

  // Quarter to rated load at 400 A/us
  result.amps = rated - light;
  result.detect_ns = -1.0;
  result.peak_phase = 0.0;
  result.peak_total = 0.0;
  result.entries = int'(step_entries);
  settle_output(200, "before the step", mean);
  v_min = mean;
  u_plant.step_load(rated, StepSlew);
  repeat (StepWindowClocks) begin
    @(negedge clk);
    if (fault === 1'b1) break;
    v_min = smaller(v_min, u_plant.vout);
    result.peak_total = larger(result.peak_total, u_plant.i_total);
    for (int k = 0; k < NumPhases; k++) result.peak_phase = larger(result.peak_phase, u_plant.il[k]);
  end
  result.undershoot_mv = (mean - v_min) * 1e3;
  result.entries = int'(step_entries) - result.entries;
  note($sformatf("%0d phases, %.2f to %.2f A step: undershoot %.2f mV, %0d STEP entries",
                 phases, light, rated, result.undershoot_mv, result.entries));
  note($sformatf("peak current, %0d phases, %.2f to %.2f A step: %.1f A per phase, %.1f A total",
                 phases, light, rated, result.peak_phase, result.peak_total));
  check(fault !== 1'b1, $sformatf("fault on the step to rated load"));
  if (fault === 1'b1) return;
  wait_us(100);
  settle_output(300, $sformatf("after the step to %.2f A", rated), mean);
  measure_steady($sformatf("%0d phases at %.2f A", phases, rated), error_lsb[1], spread_lsb[1]);

  file = $fopen({out_dir, "/rated_step.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "phases %0d vid %0d", phases, vid);
    $fdisplay(file, "light_error_lsb %.3f spread_lsb %.2f", error_lsb[0], spread_lsb[0]);
    $fdisplay(file, "rated_error_lsb %.3f spread_lsb %.2f", error_lsb[1], spread_lsb[1]);
    $fdisplay(file, "undershoot_mv %.2f", result.undershoot_mv);
    $fdisplay(file, "peak_phase_a %.1f peak_total_a %.1f", result.peak_phase, result.peak_total);
    $fclose(file);
  end
endtask

// Pins and mode must stay linear while nothing steps the load
task automatic check_no_fast(input longint unsigned events, input longint unsigned entries,
                             input longint unsigned rises, input string what);
  /*verilator no_inline_task*/
  check(step_events + release_events == events, $sformatf(
        "%s: %0d confirmed step or release events", what, step_events + release_events - events));
  check(step_entries + release_entries == entries, $sformatf(
        "%s: %0d fast-mode entries", what, step_entries + release_entries - entries));
  check(pins_fast_rises == rises, $sformatf(
        "%s: %0d fast-mode starts at the pins", what, pins_fast_rises - rises));
endtask

// VID slews at the full rate, up and down, at light and heavy load
// An up-slew at 20 mV/us charges the output capacitor with 30 A on top of the
// load, so the heavy load is 15 A per phase (at most 90 A) to stay clear of
// the overcurrent levels. A single phase cannot add 30 A at all, so with one
// phase the slews run at 5 mV/us.
localparam int SlewRateOnePhase = 1365;

function automatic real slew_load(input int phases);
  return phases >= 6 ? 90.0 : 15.0 * phases;
endfunction

task automatic test_slew_no_trigger();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  real loads[2];
  longint unsigned events;
  longint unsigned entries;
  longint unsigned rises;
  int vids[4] = '{MinSlewVid, MaxSlewVid, MinSlewVid, BootVid};

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  loads[0] = 2.0;
  loads[1] = slew_load(phases);

  begin_test(SoftStartClocks + (phases == 1 ? 2400 : 1200) * ClocksPerUs);
  log_events = 1'b1;
  u_plant.set_load(loads[0]);
  set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  if (phases == 1) reg_write(AddrSlewRate, 16'(SlewRateOnePhase));
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(30);

  foreach (loads[j]) begin
    u_plant.set_load(loads[j], 2.0);
    wait_us(loads[j] / 2.0 + 60.0);
    events  = step_events + release_events;
    entries = step_entries + release_entries;
    rises   = pins_fast_rises;
    foreach (vids[i]) begin
      move_vid(vids[i]);
      wait_us(20);
    end
    check_no_fast(events, entries, rises, $sformatf("slews at %.0f A", loads[j]));
  end
  note($sformatf("%0d phases: slews at %.0f and %.0f A, %0d armed samples", phases, loads[0],
                 loads[1], armed_samples));
endtask

task automatic wait_vref(input int code, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned limit;
  limit = clock_count + 200 * ClocksPerUs;
  while (int'(vref) != code && clock_count < limit) @(negedge clk);
  ok = int'(vref) == code;
endtask

// A 40 A step at the start, the middle and the end of a VID slew, each way
// With +SHED=1 the rail keeps eight populated phases and sheds to its fewest
// active phases before each case, as in test_step_from_shed.
task automatic test_step_during_slew();
  /*verilator no_inline_task*/
  bit ok;
  bit shed;
  int phases;
  int from_vid;
  int to_vid;
  int at_code;
  real detect;
  real mean;
  longint unsigned rises;
  int start_code;
  string where[3] = '{"start", "middle", "end"};
  string way[2] = '{"up", "down"};
  string what;

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("SHED=%d", shed)) shed = 1'b0;
  begin_test(SoftStartClocks + (shed ? 8000 : 1500) * ClocksPerUs);
  u_plant.set_load(5.0);
  if (!shed) set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  start_rail(ok);
  check(ok, "rail did not reach ON");

  for (int direction = 0; direction < 2; direction++) begin
    for (int place = 0; place < 3; place++) begin
      from_vid = direction == 0 ? MinSlewVid : MaxSlewVid;
      to_vid = direction == 0 ? MaxSlewVid : MinSlewVid;
      at_code = place == 1 ? (from_vid + to_vid) / 2 : to_vid;
      what = $sformatf("40 A step at the %s of the slew %s", where[place], way[direction]);

      move_vid(from_vid);
      settle_output(200, "at the start VID", mean);
      if (shed) shed_phases(what);

      // The VID takes effect before the write's STOP, so the start case
      // steps as soon as the write returns, a few codes into the slew
      move_vid(to_vid, 1'b0);
      if (place > 0) begin
        wait_vref(at_code, ok);
        check(ok, $sformatf("%s: vref_o never reached %0d", what, at_code));
      end
      start_code = int'(vref);
      rises = pins_fast_rises;
      u_plant.step_load(45.0, StepSlew);
      detect = -1.0;
      repeat (DetectLimitClocks + 200) begin
        @(negedge clk);
        if (detect < 0.0 && pins_fast_rises != rises) detect = detect_ns_since_step();
      end
      note($sformatf("%s (vref_o %0d): fast mode %.1f ns after the ramp start", what, start_code,
                     detect));
      check(detect >= 0.0 && detect <= DetectLimitNs, $sformatf(
            "%s: fast mode at %.1f ns (limit %.0f)", what, detect, DetectLimitNs));

      wait_vref(to_vid, ok);
      settle_output(200, what, mean);
      u_plant.step_load(5.0, StepSlew);
      wait_us(20);
      settle_output(200, {what, ", load back"}, mean);
    end
  end
endtask

// A release and then a 40 A step while RELEASE or its lockout runs
// The step starts a given time after RELEASE is entered, so it meets RELEASE
// itself or the STEP lockout after it, and must start STEP by relock.
task automatic test_release_then_step();
  /*verilator no_inline_task*/
  bit ok;
  real mean;
  real detect;
  longint unsigned rises;
  longint unsigned releases;
  longint unsigned limit;
  int delays_ns[4] = '{0, 200, 500, 800};
  string what;

  begin_test(SoftStartClocks + 800 * ClocksPerUs);
  u_plant.set_load(45.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");

  foreach (delays_ns[i]) begin
    what = $sformatf("step %0d ns after RELEASE entry", delays_ns[i]);
    settle_output(200, "at 45 A", mean);
    releases = release_entries;
    u_plant.step_load(5.0, StepSlew);
    limit = clock_count + DetectLimitClocks + 100;
    while (release_entries == releases && clock_count < limit) @(negedge clk);
    check(release_entries == releases + 1, "no RELEASE after a 40 A release");
    wait_clocks(longint'(delays_ns[i] / ClockNs));
    note($sformatf("%s: mode %s, lockout %0d", what, fast_mode.name(), fast_status.lockout));
    rises = pins_fast_rises;
    u_plant.step_load(45.0, StepSlew);
    detect = -1.0;
    repeat (DetectLimitClocks + 200) begin
      @(negedge clk);
      if (detect < 0.0 && pins_fast_rises != rises) detect = detect_ns_since_step();
    end
    note($sformatf("%s: fast mode %.1f ns after the ramp start", what, detect));
    check(detect >= 0.0 && detect <= DetectLimitNs, $sformatf(
          "%s: fast mode at %.1f ns (limit %.0f)", what, detect, DetectLimitNs));
  end
  settle_output(200, "at the end", mean);
endtask

// Repetitive steps at 1 MHz
// The load rises for 500 ns and falls for 500 ns, each edge at 400 A/us,
// between +LOW and +HIGH (5 and 45 A by default) for +PERIODS periods.
// +LEAD holds the low load for that many switching cycles before the first
// rise, and +FAST=0 writes fast.enable 0 before the steps. Surplus current
// is the inductor total minus the load, taken at the peak of each period,
// and it must not grow from the first periods to the last. No cause may
// latch and no sensed phase sample may reach the per-phase level, taken at
// its reset value, because a read before the steps would move them.
localparam int RepeatPeriods = 50;
localparam int RepeatHalfClocks = ClocksPerUs / 2;
localparam int SpreadWindowClocks = 3 * ClocksPerCycle;

// High clocks of every pin over windows of three carrier cycles
bit spread_watch_on = 1'b0;
int spread_high[NumPhases];
int spread_age = 0;
int spread_list[$];

always @(negedge clk) begin
  int low;
  int high;
  if (spread_watch_on && fault !== 1'b1) begin
    for (int k = 0; k < NumPhases; k++) if (pwm[k] === 1'b1 && pwm_oe[k] === 1'b1) spread_high[k]++;
    spread_age++;
    if (spread_age == SpreadWindowClocks) begin
      low = spread_high[0];
      high = spread_high[0];
      for (int k = 0; k < u_monitor.populated; k++) begin
        low = spread_high[k] < low ? spread_high[k] : low;
        high = spread_high[k] > high ? spread_high[k] : high;
      end
      spread_list.push_back(high - low);
      spread_age = 0;
      foreach (spread_high[k]) spread_high[k] = 0;
    end
  end else begin
    spread_age = 0;
    foreach (spread_high[k]) spread_high[k] = 0;
  end
end

task automatic test_repetitive_steps();
  /*verilator no_inline_task*/
  bit fast_on;
  int vid;
  int periods;
  int lead_cycles;
  real low_amps;
  real high_amps;
  real mean;
  real surplus[];
  real low_error;
  real high_error;
  real e;
  real first_peak;
  real last_peak;
  longint unsigned entries;
  longint unsigned releases;
  longint unsigned period_steps;
  longint unsigned period_releases;
  int chatter;
  int missed;
  bit faulted;
  logic [15:0] status;
  int spread_low;
  int spread_high_most;
  real spread_mean;
  string line;
  int file;

  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("PERIODS=%d", periods)) periods = RepeatPeriods;
  if (!$value$plusargs("LEAD=%d", lead_cycles)) lead_cycles = 0;
  if (!$value$plusargs("LOW=%f", low_amps)) low_amps = 5.0;
  if (!$value$plusargs("HIGH=%f", high_amps)) high_amps = 45.0;
  if (!$value$plusargs("FAST=%d", fast_on)) fast_on = 1'b1;
  surplus = new[periods];
  begin_test(SoftStartClocks + (600 + periods) * ClocksPerUs + lead_cycles * ClocksPerCycle);
  prepare_repetitive(vid, low_amps, fast_on, lead_cycles, CfgDefault.dpwm.populated);

  entries  = step_entries;
  releases = release_entries;
  low_error = 0.0;
  high_error = 0.0;
  chatter = 0;
  missed = 0;
  faulted = 1'b0;
  sample_watch_peak = 0;
  sample_watch_phase = 0;
  sample_watch_on = 1'b1;
  spread_list.delete();
  spread_watch_on = 1'b1;
  for (int period = 0; period < periods; period++) begin
    period_steps = step_entries;
    period_releases = release_entries;
    surplus[period] = -1e3;
    u_plant.step_load(high_amps, StepSlew);
    repeat (RepeatHalfClocks) begin
      @(negedge clk);
      if (u_plant.i_total - u_plant.i_load > surplus[period])
        surplus[period] = u_plant.i_total - u_plant.i_load;
      e = setpoint() - u_plant.vout;
      if (e > high_error) high_error = e;
      if (e < low_error) low_error = e;
      if (fault === 1'b1) faulted = 1'b1;
    end
    u_plant.step_load(low_amps, StepSlew);
    repeat (RepeatHalfClocks) begin
      @(negedge clk);
      e = setpoint() - u_plant.vout;
      if (e > high_error) high_error = e;
      if (e < low_error) low_error = e;
      if (fault === 1'b1) faulted = 1'b1;
    end
    if (step_entries == period_steps) missed++;
    if (step_entries - period_steps > 1 || release_entries - period_releases > 1) begin
      chatter++;
      if (chatter <= 5)
        note($sformatf("period %0d: %0d STEP and %0d RELEASE entries", period,
                       step_entries - period_steps, release_entries - period_releases));
    end
  end
  sample_watch_on = 1'b0;
  spread_watch_on = 1'b0;
  reg_read(AddrFaultStatus, status);

  first_peak = -1e3;
  last_peak = -1e3;
  for (int period = 0; period < 10; period++) begin
    if (surplus[period] > first_peak) first_peak = surplus[period];
    if (surplus[periods-1-period] > last_peak) last_peak = surplus[periods-1-period];
  end
  spread_low = 1 << 30;
  spread_high_most = 0;
  spread_mean = 0.0;
  line = "";
  foreach (spread_list[i]) begin
    spread_low = spread_list[i] < spread_low ? spread_list[i] : spread_low;
    spread_high_most = spread_list[i] > spread_high_most ? spread_list[i] : spread_high_most;
    spread_mean += real'(spread_list[i]) / spread_list.size();
    line = {line, $sformatf(" %0d", spread_list[i])};
  end
  note($sformatf("%0d periods of %.0f and %.0f A at VID %0d, fast mode %s: %0d STEP and %0d RELEASE entries",
                 periods, low_amps, high_amps, vid, fast_on ? "on" : "off",
                 step_entries - entries, release_entries - releases));
  note($sformatf("error from %.1f to %.1f mV, peak surplus %.1f A in the first 10 periods, %.1f A in the last 10",
                 low_error * 1e3, high_error * 1e3, first_peak, last_peak));
  note($sformatf("largest current sample %0d on phase %0d (per-phase level %0d), FAULT_STATUS 0x%04h",
                 sample_watch_peak, sample_watch_phase, oc_phase_level_read, status));
  note($sformatf("phase currents at the end of the steps:%s", phase_currents()));
  note($sformatf("high-clock spread between phases over %0d windows of three carrier cycles: %0d to %0d, mean %.1f",
                 spread_list.size(), spread_low, spread_high_most, spread_mean));
  note($sformatf("spread per window:%s", line));
  file = $fopen({out_dir, "/repetitive_steps.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "vid %0d low_a %.1f high_a %.1f periods %0d fast %0d", vid, low_amps, high_amps,
              periods, fast_on);
    $fdisplay(file, "sample_peak %0d phase %0d fault_status 0x%04h", sample_watch_peak,
              sample_watch_phase, status);
    $fdisplay(file, "currents%s", phase_currents());
    $fdisplay(file, "spread_min %0d spread_max %0d spread_mean %.1f", spread_low,
              spread_high_most, spread_mean);
    $fdisplay(file, "spread%s", line);
    $fclose(file);
  end

  if (fast_on) begin
    check(missed == 0, $sformatf("%0d steps without a STEP", missed));
    check(chatter == 0, $sformatf("%0d periods with more than one STEP or RELEASE", chatter));
    check(high_error < UvLevel * AdcLsb, "output below the UV level");
    check(-low_error < OvLevel * AdcLsb, "output above the OV level");
    check(last_peak <= first_peak + 5.0, "surplus current grows from step to step");
  end
  check(!faulted && fault === 1'b0, "fault during repetitive steps");
  check(status == 16'h0000, $sformatf("FAULT_STATUS 0x%04h after the steps", status));
  check(sample_watch_peak < oc_phase_level_read, $sformatf(
        "phase %0d current sample %0d reaches the per-phase OC level %0d", sample_watch_phase,
        sample_watch_peak, oc_phase_level_read));
  settle_output(200, "after the steps", mean);
endtask

// Error ADC pinned at full scale with fast mode armed
// Pinned high looks like a huge step and pinned low like a huge release. The
// sequencer may enter its mode once and must leave it by its maximum time,
// and the fault that follows must disarm it.
task automatic test_adc_pinned_fast(input int code);
  /*verilator no_inline_task*/
  bit ok;
  bit is_ov;
  longint unsigned pin_clock;
  longint unsigned entries;

  is_ov = code < 0;
  begin_test(2 * SoftStartClocks + 300 * ClocksPerUs);
  u_plant.set_load(10.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  fault_expected = 1'b1;
  entries = step_entries + release_entries;
  u_adc.pin(1'b1, code);
  pin_clock = clock_count;
  while (fault !== 1'b1 && clock_count - pin_clock < 40 * SampleSpacing) @(negedge clk);
  check(fault === 1'b1, $sformatf("no fault with the ADC pinned at %0d", code));
  check(step_entries + release_entries - entries <= 1, $sformatf(
        "%0d fast-mode entries with the ADC pinned", step_entries + release_entries - entries));
  if (is_ov) check(prot_status.first.ov, "first cause is not OV");
  else check(prot_status.first.uv, "first cause is not UV");
  wait_clocks(4);
  check(fast_mode == MODE_LINEAR && fast_armed === 1'b0, "fast response still armed after the fault");
  note($sformatf("pinned at %0d: %0d fast-mode entries, fault after %0d clocks", code,
                 step_entries + release_entries - entries, clock_count - pin_clock));
  check_fault_state(is_ov, "ADC pinned with fast mode");
  wait_us(2);

  u_adc.pin(1'b0);
  if (is_ov) begin
    wait_all_tristate(2000, ok);
    check(ok, "phases not tri-stated once the ADC read the real output");
  end
  clear_and_restart(100 * ClocksPerUs, "ADC pinned with fast mode");
endtask

// Target 4: false triggers under ripple and noise
// Each lap visits 0.6 V and 1.2 V. At light load the VID slews there at the
// full rate and makes small moves, then the load ramps to full and back with
// the load line on, so the AVP offset moves the reference, and the phase
// manager adds and drops phases with a short dwell. The load ramps at
// 0.5 A/us, because the phase manager's filtered total lags a faster ramp by
// tens of amperes and the active phases then reach the overcurrent level.
// Full load is the rated 15 A per populated phase, and light load a tenth of
// it. Slews stay at light load, where their 30 A of capacitor current fits
// the overcurrent levels as long as two phases are active. A light load
// below the drop level of two phases sheds the rail to one, and the slews
// then run at the one-phase rate.
// Every confirmed step or release, every mode entry and every STEP at the
// pins is a false trigger, since the load never steps. +SAMPLES sets the
// number of armed samples.
localparam int FalseTriggerDwell = 64;

localparam real FalseTriggerRamp = 0.5;

task automatic ramp_load_and_wait(input real amps);
  /*verilator no_inline_task*/
  real from;
  from = u_plant.load_goal;
  u_plant.set_load(amps, FalseTriggerRamp);
  wait_us((amps > from ? amps - from : from - amps) / FalseTriggerRamp + 30.0);
endtask

task automatic test_false_trigger();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  longint unsigned target;
  real full;
  real light;
  int vids[2] = '{MinSlewVid, MaxSlewVid};
  longint unsigned events;
  longint unsigned entries;
  longint unsigned rises;
  longint unsigned samples;
  longint unsigned false_triggers;
  int laps;
  int file;

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("SAMPLES=%d", target)) target = 100_000;
  full = RatedPerPhase * phases;
  light = 0.1 * full;

  begin_test(SoftStartClocks + target * SampleSpacing * 2);
  log_events = 1'b1;
  u_plant.set_load(light);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  if (light < real'(CfgDefault.phase.drop_level) * 0.125)
    reg_write(AddrSlewRate, 16'(SlewRateOnePhase));
  start_rail(ok);
  check(ok, "rail did not reach ON");
  enable_load_line();
  set_phase_dwell(FalseTriggerDwell);
  wait_us(50);

  events  = step_events + release_events;
  entries = step_entries + release_entries;
  rises   = pins_fast_rises;
  samples = armed_samples;
  laps    = 0;
  while (armed_samples - samples < target && fault !== 1'b1) begin
    foreach (vids[v]) begin
      ramp_load_and_wait(light);
      move_vid(vids[v]);
      wait_us(20);
      move_vid(vids[v] + (v == 0 ? 32 : -32));
      wait_us(20);
      move_vid(vids[v]);
      wait_us(20);
      ramp_load_and_wait(full);
      ramp_load_and_wait(0.7 * full);
      ramp_load_and_wait(full);
      wait_us(40);
    end
    laps++;
  end

  samples = armed_samples - samples;
  false_triggers = step_events + release_events - events;
  if (step_entries + release_entries - entries > false_triggers)
    false_triggers = step_entries + release_entries - entries;
  if (pins_fast_rises - rises > false_triggers) false_triggers = pins_fast_rises - rises;
  note($sformatf("%0d phases: %0d false triggers in %0d armed samples (%0d laps)", phases,
                 false_triggers, samples, laps));
  file = $fopen({out_dir, "/false_trigger.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "phases %0d", phases);
    $fdisplay(file, "samples %0d", samples);
    $fdisplay(file, "false_triggers %0d", false_triggers);
    $fclose(file);
  end
  check(samples >= target, $sformatf("only %0d armed samples", samples));
  check_no_fast(events, entries, rises, "false-trigger run");
endtask

// Limits written during STEP and RELEASE (design review row F)
// A limit is written so that it lands in the fast mode, just past the
// integrator the loop had before it (u_max below it during a STEP, u_min
// above it during a RELEASE). The rail then sits at the limit while the
// error pushes against it. Moving the VID puts the load's duty inside the
// limit by 12 LSB, clear of the noise in u, and the error turns. From then
// on u must follow the loop and leave the limit, so no run of updates may
// find u at the limit with the error at least 4 ADC LSB the other way for
// more than a few updates. An integrator that the
// hand-back bleed wound up past the limit would hold u there for tens of
// microseconds.
localparam int LimitAnchorRise = 34;
localparam int LimitLandAim = 8;
localparam int LimitLandTries = 8;
localparam int LimitOffset = 48;
localparam int LimitOvUvLevel = 255;
localparam int LimitGap = 12;
localparam int PinnedPullCodes = 16;
localparam int PinnedRunLimit = 8;
localparam real LimitBase = 5.0;
localparam real LimitTop = 45.0;
localparam int NeedUpdates = 1024;

int limit_stretch_after_anchor = -1;
int limit_land_latency = 80;

// Updates with u at the watched limit while x pulls away from it
bit pin_watch_on = 1'b0;
bit pin_watch_high = 1'b1;
int pin_x[$];
int pin_run = 0;
int pin_longest = 0;
int pin_at_limit = 0;
int pin_updates = 0;
real need_sum = 0.0;
int need_count = 0;

always @(negedge clk) begin
  int x;
  bit at_limit;
  bit against;
  if (!rst_n) begin
    pin_x.delete();
  end else begin
    if (duty_valid === 1'b1 && pin_x.size() > 0) begin
      x = pin_x.pop_front();
      need_sum += real'(duty);
      need_count++;
      if (pin_watch_on) begin
        at_limit = pin_watch_high ? int'(duty) == limit_u_max : int'(duty) == limit_u_min;
        against = pin_watch_high ? x <= -PinnedPullCodes : x >= PinnedPullCodes;
        pin_updates++;
        if (at_limit) pin_at_limit++;
        if (at_limit && against) pin_run++;
        else pin_run = 0;
        if (pin_run > pin_longest) pin_longest = pin_run;
      end
    end
    if (u_dut.u_compensator.x_valid_i === 1'b1)
      pin_x.push_back(int'($signed(u_dut.u_compensator.x_data_i)));
  end
end

// Mean u over a number of updates, the duty the load needs at this setpoint
task automatic measure_need(output real need);
  /*verilator no_inline_task*/
  need_sum = 0.0;
  need_count = 0;
  while (need_count < NeedUpdates) @(negedge clk);
  need = need_sum / need_count;
endtask

// Limit write whose new value reaches the compensator in the wanted mode
// The request leaves the target a fixed time after the SCL rise one bit
// before the end of the write, so we fire the load change from that rise.
// The first write only measures that time.
task automatic limit_write_in_mode(input fast_mode_e want, input logic [7:0] addr,
                                   input int value, input real load_after, output bit landed);
  /*verilator no_inline_task*/
  longint unsigned anchor;
  longint unsigned fire;
  longint unsigned entry;
  longint signed delay;
  bit ack;

  fire = 0;
  entry = 0;
  arm_limit_write(addr, value);
  fork
    reg_write_ack(addr, 16'(value), ack);
    begin
      repeat (LimitAnchorRise) @(posedge scl);
      anchor = clock_count;
      if (limit_stretch_after_anchor > 0) begin
        delay = longint'(limit_stretch_after_anchor) + 2 - LimitLandAim - limit_land_latency;
        if (delay > 0) wait_clocks(delay);
        fire = clock_count;
        u_plant.step_load(load_after, StepSlew);
        while (fast_mode == MODE_LINEAR && clock_count < fire + 400) @(negedge clk);
        entry = clock_count;
      end
    end
  join
  while (limit_write_armed || limit_write_due) @(negedge clk);
  check(ack, $sformatf("write of %0d to 0x%02h refused", value, addr));
  if (limit_stretch_after_anchor < 0) limit_stretch_after_anchor = int'(limit_write_clock - 2 - anchor);
  if (fire != 0 && entry > fire && entry < fire + 400) limit_land_latency = int'(entry - fire);
  landed = fire != 0 && limit_write_mode == want;
  note($sformatf("limit %0d written to 0x%02h, reached the compensator in %s", value, addr,
                 limit_write_mode.name()));
endtask

task automatic limit_case(input fast_mode_e want);
  /*verilator no_inline_task*/
  bit landed;
  bit high;
  logic [7:0] addr;
  int base_vid;
  int limit;
  int vid_move;
  real need_before;
  real need_after;
  real mean;
  string what;

  high = want == MODE_STEP;
  addr = high ? AddrCompUMax : AddrCompUMin;
  base_vid = BootVid;
  what = high ? "u_max in STEP" : "u_min in RELEASE";

  // Duty at the load before and after the event
  u_plant.set_load(high ? LimitBase : LimitTop, 2.0);
  wait_us(25);
  settle_output(300, what, mean);
  measure_need(need_before);
  u_plant.set_load(high ? LimitTop : LimitBase, 2.0);
  wait_us(25);
  settle_output(300, what, mean);
  measure_need(need_after);

  // Just past the loop's integrator, and a VID move that brings the duty the
  // load needs LimitGap inside the limit
  limit = high ? int'(need_before) - LimitOffset : int'(need_before) + LimitOffset + 1;
  vid_move = int'((need_after - real'(limit) + (high ? LimitGap : -LimitGap)) * 65536.0 /
                  real'(CfgDefault.comp.kff));
  note($sformatf("%s: duty %.1f before and %.1f after the event, limit %0d, VID move %0d", what,
                 need_before, need_after, limit, -vid_move));

  landed = 1'b0;
  for (int attempt = 0; attempt < LimitLandTries && !landed; attempt++) begin
    write_limit(addr, high ? UMax : UMin);
    u_plant.set_load(high ? LimitBase : LimitTop, 2.0);
    wait_us(25);
    settle_output(300, what, mean);
    wait_us(5);
    limit_write_in_mode(want, addr, limit, high ? LimitTop : LimitBase, landed);
  end
  check(landed, $sformatf("%s: write never reached the compensator in %s", what, want.name()));
  if (!landed) return;

  // At the limit against the error, then the error turns
  wait_us(20);
  pin_watch_high = high;
  pin_run = 0;
  pin_longest = 0;
  pin_at_limit = 0;
  pin_updates = 0;
  pin_watch_on = 1'b1;
  move_vid(base_vid - vid_move);
  wait_us(100);
  pin_watch_on = 1'b0;
  note($sformatf("%s: after the VID move, %0d of %0d updates at %0d, longest run against the error %0d",
                 what, pin_at_limit, pin_updates, limit, pin_longest));
  check(pin_at_limit > 0, $sformatf("%s: u never sat at the limit after the VID move", what));
  check(pin_longest <= PinnedRunLimit, $sformatf(
        "%s: u held at the limit for %0d updates with the error pulling it away", what,
        pin_longest));
  settle_output(300, {what, ", after the VID move"}, mean);

  // Back to the reset limits and VID
  write_limit(addr, high ? UMax : UMin);
  move_vid(base_vid);
  settle_output(300, {what, ", limit restored"}, mean);
endtask

// The OV and UV levels go to their largest setting, because u held at a
// limit moves the output by about 75 mV on top of the release overshoot.
task automatic test_limit_in_fast_mode();
  /*verilator no_inline_task*/
  bit ok;
  begin_test(SoftStartClocks + 20 * LimitLandTries * 200 * ClocksPerUs);
  u_plant.set_load(LimitBase);
  set_phase_management(1'b0);
  reg_write(AddrOv, 16'((CfgDefault.prot.ov_debounce << 8) | LimitOvUvLevel));
  reg_write(AddrUv, 16'((CfgDefault.prot.uv_debounce << 8) | LimitOvUvLevel));
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(50);
  limit_case(MODE_STEP);
  limit_case(MODE_RELEASE);
  note($sformatf("%0d fast-mode exits checked, %0d exempt with u outside the limits, largest u step %0d LSB",
                 exits_checked, exits_exempt, exit_largest_step));
endtask

// Rated load ramps from shed phases
// The rail sheds at 3 A with a short dwell and drop time-out, and for two
// phases a raised floor holds the count there. Then every setting goes back
// to its reset value, and 50 switching cycles later the load ramps to
// +LOAD at each slope of +SLOPES (A/us), with a fresh shed before each. No
// cause may latch and no sensed sample may reach the per-phase level during
// the ramp and the 200 switching cycles after it. With +POSITIONS above 1
// each slope is run that many times, the ramp starting +SPACING clocks
// further after a rise of phase 0 each time. +START instead places every
// ramp at a carrier, counted from 1 in the clock in which phase 0 rises at
// the pins, plus the position times +SPACING. +VID moves the reference
// after the start. +RANDOM=n runs n ramps at a random load, slope, VID and
// carrier from the ranges below, on the +SEED stream.
// +SHED chooses how the rail sheds: full (above), quick (a drop time-out of
// 2 cycles and the dwell and time-out written as one burst), or dwell (the
// short dwell alone, then the dwell and the soft-start rate written back).
// Everything judged here comes from the pins.
localparam real RampBase = 3.0;
localparam int RampShedDwell = 5;
localparam int RampShedTimeout = 16;
localparam int RampQuickTimeout = 2;
localparam int RampStartRate = 5000;
localparam int RampLeadCycles = 50;
localparam int RampTailCycles = 200;
localparam real RampShedLimitUs = 3000.0;
localparam real RampRandomLoadLow = 90.0;
localparam real RampRandomLoadHigh = 120.0;
localparam real RampRandomSlopeLow = 14.0;
localparam real RampRandomSlopeHigh = 24.0;

typedef struct {
  real slope;
  int position;
  int sample_peak;
  int sample_phase;
  real peak_phase;
  int peak_phase_index;
  bit faulted;
  logic [15:0] fault_status;
  real amps;
  int vid;
  int carrier;
  real sample_phase_peak;
} ramp_result_t;

task automatic shed_for_ramp(input int active, input string what, output bit ok);
  /*verilator no_inline_task*/
  logic [NumPhases-1:0] mask;
  logic [15:0] status;
  longint unsigned limit;

  mask = (NumPhases'(1) << active) - 1;
  if (active > CfgDefault.phase.min_active) set_min_active(active);
  reg_write(AddrPhDropTimeout, 16'(RampShedTimeout));
  set_phase_dwell(RampShedDwell);
  limit = clock_count + longint'(RampShedLimitUs * ClocksPerUs);
  while (pwm_oe !== mask && clock_count < limit && fault !== 1'b1) @(negedge clk);

  // Reset values again before the ramp
  set_phase_dwell(CfgDefault.phase.dwell_cycles);
  reg_write(AddrPhDropTimeout, 16'(CfgDefault.phase.drop_timeout_cycles));
  if (active > CfgDefault.phase.min_active) set_min_active(CfgDefault.phase.min_active);
  reg_write(AddrSoftStartRate, 16'(CfgDefault.ref_gen.soft_start_rate));
  reg_read(AddrPhStatus, status);
  ok = pwm_oe === mask && int'(status[3:0]) == active && status[4] == 1'b0;
  check(ok, $sformatf("%s: not shed to %0d phases (drive enables %b, PH_STATUS 0x%04h)", what,
                      active, pwm_oe, status));
endtask

// Quick shed: the leaving phases carry almost nothing at 3 A, so a short
// time-out only saves time
task automatic shed_quick_for_ramp(input int active, input string what, output bit ok);
  /*verilator no_inline_task*/
  logic [NumPhases-1:0] mask;
  logic [15:0] values[];
  longint unsigned limit;
  bit ack;

  mask = (NumPhases'(1) << active) - 1;
  values = new[2];
  if (active > CfgDefault.phase.min_active) set_min_active(active);
  values[0] = 16'(RampShedDwell);
  values[1] = 16'(RampQuickTimeout);
  reg_write_burst(AddrPhDwell, values, ack);
  check(ack, $sformatf("%s: shed settings refused", what));
  limit = clock_count + longint'(RampShedLimitUs * ClocksPerUs);
  while (pwm_oe !== mask && clock_count < limit && fault !== 1'b1) @(negedge clk);

  values[0] = 16'(CfgDefault.phase.dwell_cycles);
  values[1] = 16'(CfgDefault.phase.drop_timeout_cycles);
  reg_write_burst(AddrPhDwell, values, ack);
  check(ack, $sformatf("%s: reset values of the shed settings refused", what));
  if (active > CfgDefault.phase.min_active) set_min_active(CfgDefault.phase.min_active);
  ok = pwm_oe === mask;
  check(ok, $sformatf("%s: not shed to %0d phases (drive enables %b)", what, active, pwm_oe));
endtask

// Short dwell alone, the drop time-out stays at its reset value
task automatic shed_dwell_for_ramp(input int active, input string what, output bit ok);
  /*verilator no_inline_task*/
  logic [NumPhases-1:0] mask;
  logic [15:0] status;
  longint unsigned limit;

  mask = (NumPhases'(1) << active) - 1;
  if (active > CfgDefault.phase.min_active) set_min_active(active);
  set_phase_dwell(RampShedDwell);
  limit = clock_count + longint'(RampShedLimitUs * ClocksPerUs);
  while (pwm_oe !== mask && clock_count < limit && fault !== 1'b1) @(negedge clk);

  set_phase_dwell(CfgDefault.phase.dwell_cycles);
  if (active > CfgDefault.phase.min_active) set_min_active(CfgDefault.phase.min_active);
  reg_write(AddrSoftStartRate, 16'(CfgDefault.ref_gen.soft_start_rate));
  reg_read(AddrPhStatus, status);
  ok = pwm_oe === mask && int'(status[3:0]) == active && status[4] == 1'b0;
  check(ok, $sformatf("%s: not shed to %0d phases (drive enables %b, PH_STATUS 0x%04h)", what,
                      active, pwm_oe, status));
endtask

task automatic shed_by_recipe(input string recipe, input int active, input string what,
                              output bit ok);
  /*verilator no_inline_task*/
  case (recipe)
    "quick": shed_quick_for_ramp(active, what, ok);
    "dwell": shed_dwell_for_ramp(active, what, ok);
    default: shed_for_ramp(active, what, ok);
  endcase
endtask

// Wait for a carrier, phase 0 rising at the pins in carrier 1
task automatic wait_ramp_carrier(input int carrier, input string what);
  /*verilator no_inline_task*/
  wait_phase0_rise(what);
  repeat ((carrier + ClocksPerCycle - 1) % ClocksPerCycle) @(negedge clk);
endtask

task automatic restart_for_ramp(input string what);
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned limit;
  fault_expected = 1'b1;
  overcurrent_expected = 1'b1;
  u_plant.set_load(RampBase);
  set_enable(1'b0);
  limit = clock_count + 400 * ClocksPerUs;
  while (fault === 1'b1 && clock_count < limit) @(negedge clk);
  check(fault === 1'b0, $sformatf("%s: fault not cleared 400 us after en fell", what));
  reg_write(AddrSoftStartRate, 16'(RampStartRate));
  wait_clocks(4);
  fault_expected = 1'b0;
  overcurrent_expected = 1'b0;
  set_enable(1'b1);
  wait_pgood(SoftStartClocks + 40_000, ok);
  check(ok, $sformatf("%s: rail did not restart", what));
endtask

task automatic wait_phase0_rise(input string what);
  /*verilator no_inline_task*/
  longint unsigned limit;
  limit = clock_count + 4 * ClocksPerCycle;
  @(negedge clk);
  while (!(pwm[0] === 1'b1 && pwm_oe[0] === 1'b1) && clock_count < limit) @(negedge clk);
  while (pwm[0] === 1'b1 && clock_count < limit) @(negedge clk);
  while (!(pwm[0] === 1'b1 && pwm_oe[0] === 1'b1) && clock_count < limit) @(negedge clk);
  check(clock_count < limit, $sformatf("%s: no rise of phase 0", what));
endtask

task automatic run_ramp_case(input real amps, input real slope, output ramp_result_t result);
  /*verilator no_inline_task*/
  longint unsigned ramp_clocks;
  real phase_peak[NumPhases];

  result.slope = slope;
  result.position = 0;
  result.peak_phase = 0.0;
  result.peak_phase_index = 0;
  result.faulted = 1'b0;
  result.amps = amps;
  result.vid = int'(vref);
  result.carrier = -1;
  foreach (phase_peak[k]) phase_peak[k] = u_plant.il[k];
  sample_watch_peak = 0;
  sample_watch_phase = 0;
  sample_watch_on = 1'b1;
  u_plant.set_load(amps, slope);
  ramp_clocks = longint'((amps - RampBase) / slope * ClocksPerUs) + RampTailCycles * ClocksPerCycle;
  repeat (ramp_clocks) begin
    @(negedge clk);
    if (fault === 1'b1) result.faulted = 1'b1;
    for (int k = 0; k < NumPhases; k++) begin
      if (u_plant.il[k] > result.peak_phase) begin
        result.peak_phase = u_plant.il[k];
        result.peak_phase_index = k;
      end
      if (u_plant.il[k] > phase_peak[k]) phase_peak[k] = u_plant.il[k];
    end
  end
  sample_watch_on = 1'b0;
  result.sample_peak = sample_watch_peak;
  result.sample_phase = sample_watch_phase;
  result.sample_phase_peak = phase_peak[sample_watch_phase];
  reg_read(AddrFaultStatus, result.fault_status);
endtask

task automatic test_ramp_from_shed();
  /*verilator no_inline_task*/
  bit ok;
  int active;
  real amps;
  real mean;
  string slopes_text;
  real slopes[$];
  ramp_result_t results[$];
  ramp_result_t result;
  string what;
  int file;
  int positions;
  int spacing;
  int start;
  int vid;
  int random_count;
  string recipe;
  int cases;
  int worst;
  real case_amps[$];
  real case_slopes[$];
  int case_vids[$];
  int case_carriers[$];
  int case_positions[$];
  int current_vid;

  if (!$value$plusargs("ACTIVE=%d", active)) active = 1;
  if (!$value$plusargs("POSITIONS=%d", positions)) positions = 1;
  if (!$value$plusargs("SPACING=%d", spacing)) spacing = 64;
  if (!$value$plusargs("LOAD=%f", amps)) amps = 60.0;
  if (!$value$plusargs("SLOPES=%s", slopes_text)) slopes_text = "5,10,15,20,40";
  if (!$value$plusargs("START=%d", start)) start = -1;
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  if (!$value$plusargs("RANDOM=%d", random_count)) random_count = 0;
  if (!$value$plusargs("SHED=%s", recipe)) recipe = "full";
  parse_amps(slopes_text, slopes);
  check(slopes.size() > 0, $sformatf("bad slope list: +SLOPES=%s", slopes_text));
  check(recipe == "full" || recipe == "quick" || recipe == "dwell", $sformatf(
        "bad shed recipe: +SHED=%s", recipe));

  // Cases, in the order they run
  if (random_count > 0) begin
    for (int i = 0; i < random_count; i++) begin
      case_vids.push_back(MinSlewVid + int'(random_range(MaxSlewVid - MinSlewVid)));
      case_amps.push_back(RampRandomLoadLow +
                          real'(random_range(int'((RampRandomLoadHigh - RampRandomLoadLow) * 10))) / 10.0);
      case_slopes.push_back(RampRandomSlopeLow +
                            real'(random_range(int'((RampRandomSlopeHigh - RampRandomSlopeLow) * 10))) / 10.0);
      case_carriers.push_back(int'(random_range(ClocksPerCycle - 1)));
      case_positions.push_back(0);
    end
  end else begin
    foreach (slopes[i])
    for (int position = 0; position < positions; position++) begin
      case_vids.push_back(vid);
      case_amps.push_back(amps);
      case_slopes.push_back(slopes[i]);
      case_carriers.push_back(start < 0 ? -1 : (start + position * spacing) % ClocksPerCycle);
      case_positions.push_back(position);
    end
  end
  cases = case_amps.size();

  begin_test(longint'(cases) * 5000 * ClocksPerUs + (recipe == "dwell" ? 5000 * ClocksPerUs : 0));
  u_plant.set_load(RampBase);
  reg_write(AddrSoftStartRate, 16'(RampStartRate));
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  read_oc_phase_level();
  if (recipe == "quick") reg_write(AddrSoftStartRate, 16'(CfgDefault.ref_gen.soft_start_rate));
  current_vid = BootVid;

  for (int i = 0; i < cases; i++) begin
    what = $sformatf("ramp to %.0f A at %.0f A/us from %0d active", case_amps[i], case_slopes[i],
                     active);
    if (random_count > 0 || start >= 0 || vid != BootVid)
      what = $sformatf("ramp to %.1f A at %.1f A/us from %0d active at VID %0d", case_amps[i],
                       case_slopes[i], active, case_vids[i]);
    if (case_carriers[i] >= 0) what = $sformatf("%s, carrier %0d", what, case_carriers[i]);
    else if (positions > 1)
      what = $sformatf("%s, %0d clocks after a rise of phase 0", what, case_positions[i] * spacing);
    settle_output(200, {what, ", at 3 A"}, mean);
    if (case_vids[i] != current_vid) begin
      move_vid(case_vids[i]);
      current_vid = case_vids[i];
      settle_output(200, {what, ", at 3 A after the VID move"}, mean);
    end
    shed_by_recipe(recipe, active, what, ok);
    wait_clocks(RampLeadCycles * ClocksPerCycle);
    if (case_carriers[i] >= 0) begin
      wait_ramp_carrier(case_carriers[i], what);
    end else if (positions > 1) begin
      wait_phase0_rise(what);
      wait_clocks(case_positions[i] * spacing);
    end
    run_ramp_case(case_amps[i], case_slopes[i], result);
    result.position = case_positions[i] * spacing;
    result.carrier = case_carriers[i];
    results.push_back(result);
    note($sformatf("%s: largest sample %0d on phase %0d (its inductor peak %.1f A), peak inductor current %.1f A on phase %0d, FAULT_STATUS 0x%04h, currents at the end%s",
                   what, result.sample_peak, result.sample_phase, result.sample_phase_peak,
                   result.peak_phase, result.peak_phase_index, result.fault_status,
                   phase_currents()));
    check(!result.faulted, $sformatf("%s: fault_o high", what));
    check(result.fault_status == 16'h0000, $sformatf("%s: FAULT_STATUS 0x%04h", what,
                                                     result.fault_status));
    check(result.sample_peak < oc_phase_level_read, $sformatf(
          "%s: phase %0d current sample %0d reaches the per-phase OC level %0d", what,
          result.sample_phase, result.sample_peak, oc_phase_level_read));

    // Back to 3 A for the next shed
    if (result.faulted) begin
      restart_for_ramp(what);
      if (recipe == "quick") reg_write(AddrSoftStartRate, 16'(CfgDefault.ref_gen.soft_start_rate));
    end
    u_plant.set_load(RampBase, ReleaseSlew);
    wait_us((case_amps[i] - RampBase) / ReleaseSlew + 20.0);
  end

  worst = 0;
  foreach (results[i]) if (results[i].sample_peak > results[worst].sample_peak) worst = i;
  if (results.size() > 0)
    note($sformatf("largest sample of %0d ramps: %0d (%.3f A) on phase %0d, inductor peak %.1f A, ramp to %.1f A at %.1f A/us, VID %0d, start %0d clocks after a rise of phase 0, carrier %0d",
                   results.size(), results[worst].sample_peak, results[worst].sample_peak * 0.125,
                   results[worst].sample_phase, results[worst].sample_phase_peak,
                   results[worst].amps, results[worst].slope, results[worst].vid,
                   results[worst].position, results[worst].carrier));

  file = $fopen({out_dir, "/ramp_from_shed.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "# ramps from %0d active phases, per-phase level %0d", active,
              oc_phase_level_read);
    $fdisplay(file, "# slope_a_per_us start_clocks sample_peak sample_phase peak_phase_a peak_phase fault_status load_a vid carrier sample_phase_peak_a");
    foreach (results[i])
      $fdisplay(file, "%.1f %0d %0d %0d %.1f %0d 0x%04h %.1f %0d %0d %.1f", results[i].slope,
                results[i].position, results[i].sample_peak, results[i].sample_phase,
                results[i].peak_phase, results[i].peak_phase_index, results[i].fault_status,
                results[i].amps, results[i].vid, results[i].carrier,
                results[i].sample_phase_peak);
    $fclose(file);
  end
endtask

// On-time guard of a LINEAR pulse that a STEP crosses
// One phase with u held at 100 (6 counts, clamped up to ton_min 100),
// toff_min 60, every STEP exactly 8 clocks and no lockout. The error ADC is
// pinned at 0 and strobes at carrier 9 mod 16. Two codes of 20 at carriers
// 457 and 473 confirm STEP A, which holds phase 0 high at 482 to 489. It
// falls at 490, outside its window, so the off-time guard delays the next
// rise to carrier 38. Codes of 20 at 25, 41 and 57 confirm STEP B at 66 to
// 73, inside the window. That pulse began in LINEAR and must keep its
// on-time guard, so it falls at carrier 138 after 100 clocks high.
// Carriers are those of the clock in which the pins show an edge, taken
// from the steady rise of phase 0 one clock after its cycle start, so a
// LINEAR pulse of n counts is high at 1 to n. We hold the plant output at
// the mean of these pulses and keep the current sense pins idle, because
// with the ADC pinned the open-loop phase current would pass any level.
localparam int GuardU = 100;
localparam int GuardTonMin = 100;
localparam int GuardToffMin = 60;
localparam int GuardStrobeCarrier = 9;
localparam int GuardCode = 20;
localparam int GuardRise = 38;
localparam int GuardFall = 138;
localparam int GuardFirstCode = 457;
localparam int GuardStepARise = 482;
localparam int GuardStepAFall = 490;
localparam int GuardWatchEnd = 300;

longint unsigned guard_cycle_clock = 0;

function automatic int guard_carrier(input longint unsigned clock);
  return int'((clock - guard_cycle_clock) % ClocksPerCycle);
endfunction

task automatic wait_guard_strobe(input int carrier, output longint unsigned strobe_clock);
  /*verilator no_inline_task*/
  longint unsigned limit;
  limit = clock_count + 2 * ClocksPerCycle;
  strobe_clock = 0;
  while (clock_count < limit) begin
    @(negedge clk);
    if (err_valid === 1'b1 && guard_carrier(clock_count) == carrier) begin
      strobe_clock = clock_count;
      return;
    end
  end
  fail($sformatf("no error strobe at carrier %0d", carrier));
endtask

task automatic test_step_guard_crossed();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned limit;
  longint unsigned strobe_clock;
  longint unsigned rise_clock;
  int residue;
  int step_a_from;
  int step_a_to;
  int rise;
  int fall;
  logic pwm_q;

  begin_test(SoftStartClocks + 400 * ClocksPerUs);
  u_adc.pin(1'b1, 0);
  direct_isense = 1'b1;
  direct_isense_valid = '0;
  u_plant.force_output(1'b1, real'(GuardTonMin) / real'(ClocksPerCycle) * u_plant.vin);

  set_phase_management(1'b0);
  set_populated(1);
  reg_write(AddrDpwmDither, 16'h0000);
  reg_write(AddrCompUMin, 16'(GuardU));
  reg_write(AddrCompUMax, 16'(GuardU));
  reg_write(AddrDpwmTonMin, 16'(GuardTonMin));
  reg_write(AddrDpwmToffMin, 16'(GuardToffMin));
  reg_write(AddrFastStepClocks, 16'h0808);
  reg_write(AddrFastLockout, 16'h0000);
  reg_write(AddrDetReleaseLevel, 16'd4095);
  reg_write(AddrSoftStartRate, 16'(RampStartRate));
  u_monitor.ton_min = GuardTonMin;
  u_monitor.toff_min = GuardToffMin;
  pulse_ton_min = GuardTonMin;
  pulse_toff_min = GuardToffMin;
  set_enable(1'b1);
  wait_pgood(SoftStartClocks + 40_000, ok);
  check(ok, "rail did not reach ON");
  if (!ok) return;
  wait_clocks(4 * ClocksPerCycle);

  // Carrier from the steady rise of phase 0
  pwm_q = pwm[0];
  limit = clock_count + 2 * ClocksPerCycle;
  rise_clock = 0;
  while (clock_count < limit && rise_clock == 0) begin
    @(negedge clk);
    if (pwm[0] === 1'b1 && pwm_q !== 1'b1) rise_clock = clock_count;
    pwm_q = pwm[0];
  end
  check(rise_clock != 0, "phase 0 never rises");
  if (rise_clock == 0) return;
  guard_cycle_clock = rise_clock - 1;

  // Strobes at carrier 9 mod 16
  limit = clock_count + ClocksPerCycle;
  while (err_valid !== 1'b1 && clock_count < limit) @(negedge clk);
  residue = guard_carrier(clock_count) % SampleSpacing;
  u_adc.strobe_phase = (u_adc.strobe_phase + GuardStrobeCarrier + SampleSpacing - residue) %
      SampleSpacing;
  wait_clocks(8 * SampleSpacing);
  wait_guard_strobe(GuardStrobeCarrier + 4 * SampleSpacing, strobe_clock);
  if (strobe_clock == 0) return;
  wait_clocks(2 * ClocksPerCycle);

  // STEP A from codes at 457 and 473
  wait_guard_strobe(GuardFirstCode - SampleSpacing, strobe_clock);
  u_adc.override_next(GuardCode, 2);
  step_a_from = -1;
  step_a_to = -1;
  pwm_q = pwm[0];
  while (guard_carrier(clock_count) != GuardStrobeCarrier) begin
    @(negedge clk);
    if (pwm[0] === 1'b1 && pwm_q !== 1'b1) step_a_from = guard_carrier(clock_count);
    if (pwm[0] !== 1'b1 && pwm_q === 1'b1) step_a_to = guard_carrier(clock_count);
    pwm_q = pwm[0];
  end
  check(err_valid === 1'b1, "no error strobe at carrier 9 after STEP A");

  // STEP B from codes at 25, 41 and 57
  u_adc.override_next(GuardCode, 3);
  rise = -1;
  fall = -1;
  while (guard_carrier(clock_count) != GuardWatchEnd) begin
    @(negedge clk);
    if (pwm[0] === 1'b1 && pwm_q !== 1'b1 && rise < 0) rise = guard_carrier(clock_count);
    if (pwm[0] !== 1'b1 && pwm_q === 1'b1 && fall < 0) fall = guard_carrier(clock_count);
    pwm_q = pwm[0];
  end
  note($sformatf("STEP A high from carrier %0d, low again at %0d; next pulse rises at %0d and falls at %0d, %0d clocks high",
                 step_a_from, step_a_to, rise, fall, fall - rise));
  check(step_a_from == GuardStepARise && step_a_to == GuardStepAFall, $sformatf(
        "STEP A not seen at carriers %0d to %0d (high from %0d, low at %0d)", GuardStepARise,
        GuardStepAFall - 1, step_a_from, step_a_to));
  check(rise == GuardRise, $sformatf("pulse after STEP A rises at carrier %0d, not %0d", rise,
                                     GuardRise));
  check(fall == GuardFall, $sformatf(
        "pulse that STEP B crossed falls at carrier %0d after %0d clocks high, expected %0d after %0d",
        fall, fall - rise, GuardFall, GuardTonMin));
endtask

task automatic run_fast_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "step_grid": test_step_grid();
    "step_from_shed": test_step_from_shed();
    "slew_no_trigger": test_slew_no_trigger();
    "step_during_slew": test_step_during_slew();
    "release_then_step": test_release_then_step();
    "repetitive_steps": test_repetitive_steps();
    "repetitive_load": test_repetitive_load();
    "repetitive_sweep": test_repetitive_sweep();
    "adc_pinned_fast_high": test_adc_pinned_fast(255);
    "adc_pinned_fast_low": test_adc_pinned_fast(-256);
    "false_trigger": test_false_trigger();
    "rated_step": test_rated_step();
    "limit_in_fast_mode": test_limit_in_fast_mode();
    "ramp_from_shed": test_ramp_from_shed();
    "step_guard_crossed": test_step_guard_crossed();
    default: found = 1'b0;
  endcase
endtask
