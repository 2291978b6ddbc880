// Rated releases of tb_top: overshoot with fast mode on and off

localparam real ReleaseRampUp = 2.0;
localparam int ReleasePositionCount = 4;
localparam int ReleaseSettleUs = 300;

typedef struct {
  int position;
  real overshoot_mv;
  real low_current;
  int low_phase;
  int release_entries;
  int step_entries;
  int release_clocks;
  bit faulted;
  fault_cause_t first_cause;
} release_result_t;

// Output and phase extremes while a release case runs
bit release_watch_on = 1'b0;
int release_watch_phases = NumPhases;
real release_peak = 0.0;
real release_low_current = 0.0;
int release_low_phase = 0;
int release_mode_clocks = 0;

always @(negedge clk) begin
  if (release_watch_on) begin
    if (u_plant.vout - setpoint() > release_peak) release_peak = u_plant.vout - setpoint();
    for (int k = 0; k < release_watch_phases; k++) begin
      if (u_plant.il[k] < release_low_current) begin
        release_low_current = u_plant.il[k];
        release_low_phase = k;
      end
    end
    if (fast_mode == MODE_RELEASE) release_mode_clocks++;
  end
end

// One release from rated load to 0 A at 400 A/us
// The load first climbs back to rated at 2 A/us, slow enough for the linear
// loop, and the output settles there. The release then starts a random number
// of samples into the carrier and position clocks after a conversion, as the
// load steps do. The watch runs over the 20 us window and the settling that
// follows. A fault does not end the window, because the OV hold that follows
// an OV trip is part of what the output does, but the case skips the settling.
task automatic run_release_case(input real rated, input int position,
                                output release_result_t result);
  /*verilator no_inline_task*/
  real mean;
  real ramp_us;
  longint unsigned releases;
  longint unsigned steps;

  result.position = position;
  result.faulted = 1'b0;
  result.first_cause = '0;

  ramp_us = (rated - u_plant.load_source) / ReleaseRampUp + 30.0;
  u_plant.set_load(rated, ReleaseRampUp);
  wait_us(ramp_us);
  settle_output(200, $sformatf("at %.0f A before the release", rated), mean);

  wait_clocks(random_range(ClocksPerCycle / SampleSpacing - 1) * SampleSpacing);
  align_to_sample(position);
  releases = release_entries;
  steps = step_entries;
  release_peak = u_plant.vout - setpoint();
  release_low_current = rated;
  release_low_phase = 0;
  release_mode_clocks = 0;
  release_watch_on = 1'b1;
  u_plant.step_load(0.0, StepSlew);
  repeat (StepWindowClocks) begin
    @(negedge clk);
    if (fault === 1'b1 && !result.faulted) begin
      result.faulted = 1'b1;
      result.first_cause = prot_status.first;
    end
  end
  if (!result.faulted) settle_output(ReleaseSettleUs, "after the release", mean);
  release_watch_on = 1'b0;

  if (fault === 1'b1 && !result.faulted) begin
    result.faulted = 1'b1;
    result.first_cause = prot_status.first;
  end
  result.overshoot_mv = release_peak * 1e3;
  result.low_current = release_low_current;
  result.low_phase = release_low_phase;
  result.release_entries = int'(release_entries - releases);
  result.step_entries = int'(step_entries - steps);
  result.release_clocks = release_mode_clocks;
endtask

function automatic string cause_mark(input release_result_t result);
  if (!result.faulted) return "  ";
  if (result.first_cause.ov) return "ov";
  if (result.first_cause.uv) return "uv";
  if (result.first_cause.oc_total || result.first_cause.oc_phase) return "oc";
  return "ft";
endfunction

task automatic print_release_table(input string title, input release_result_t with_fast[$],
                                   input release_result_t without_fast[$]);
  /*verilator no_inline_task*/
  int file;
  string line;
  real cut;

  file = $fopen({out_dir, "/release.txt"}, "w");
  note(title);
  line = {"  pos  over_on_mv  over_on_lsb  over_off_mv  over_off_lsb    cut_%",
          "  low_on_a  low_off_a  release_clocks  releases_on  steps_on"};
  $display("%s", line);
  if (file != 0) $fdisplay(file, "# %s\n#%s", title, line);
  foreach (with_fast[i]) begin
    cut = 100.0 * (1.0 - with_fast[i].overshoot_mv / without_fast[i].overshoot_mv);
    line = $sformatf(
        "  %3d  %10.2f  %11.1f  %11.2f%s  %11.1f  %7.1f  %8.1f  %9.1f  %14d  %11d  %8d",
        with_fast[i].position,
        with_fast[i].overshoot_mv,
        with_fast[i].overshoot_mv / (AdcLsb * 1e3),
        without_fast[i].overshoot_mv,
        cause_mark(without_fast[i]),
        without_fast[i].overshoot_mv / (AdcLsb * 1e3),
        cut,
        with_fast[i].low_current,
        without_fast[i].low_current,
        with_fast[i].release_clocks,
        with_fast[i].release_entries,
        with_fast[i].step_entries
    );
    $display("%s", line);
    if (file != 0) $fdisplay(file, "%s", line);
  end
  if (file != 0) $fclose(file);
endtask

// Rated release at one populated count and VID
// Phase management is off, so every populated phase is active. Each of four
// positions within the sample period runs with fast mode on and then again
// with fast.enable written to 0. With fast mode on no cause may latch and
// the output must stay inside the OV level in force. Without fast mode a
// fault is allowed, the rail restarts, and an overshoot up to an OV trip is
// a lower bound of what the linear loop alone would give, since the OV hold
// pulls the output down at least as hard.
task automatic test_release_rated();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  int vid;
  real rated;
  logic [15:0] value;
  real ov_mv;
  release_result_t with_fast[$];
  release_result_t without_fast[$];
  release_result_t result;
  int positions[$];
  int recoveries;
  real worst_on;
  real worst_off;
  real lowest_on;
  real lowest_off;
  real cut;
  real worst_cut;
  int file;
  string pass_name[2] = '{"on", "off"};

  if (!$value$plusargs("PHASES=%d", phases)) phases = CfgDefault.dpwm.populated;
  if (!$value$plusargs("VID=%d", vid)) vid = BootVid;
  rated = RatedPerPhase * phases;
  for (int p = 0; p < ReleasePositionCount; p++)
    positions.push_back((p + 1) * (SampleSpacing / ReleasePositionCount) - 1);

  begin_test((MaxRecoveries + 2 + ReleasePositionCount) * SoftStartMaxClocks +
             2 * ReleasePositionCount * (ReleaseSettleUs + 500) * ClocksPerUs);
  u_plant.set_load(ClearLoad);
  set_phase_management(1'b0);
  if (phases != CfgDefault.dpwm.populated) set_populated(phases);
  release_watch_phases = phases;
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (vid != BootVid) move_vid(vid);
  reg_read(AddrOv, value);
  ov_mv = real'(value[7:0]) * AdcLsb * 1e3;
  wait_us(50);
  note($sformatf("%0d phases at VID %0d, %.0f A releases at %.0f A/us, OV level %.2f mV",
                 phases, vid, rated, StepSlew, ov_mv));

  recoveries = 0;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) set_fast_enable(1'b0);
    foreach (positions[i]) begin
      if (pass == 1) fault_expected = 1'b1;
      run_release_case(rated, positions[i], result);
      note({$sformatf("fast mode %s, release at position %0d: overshoot %.2f mV (%.1f LSB), ",
                      pass_name[pass], positions[i], result.overshoot_mv,
                      result.overshoot_mv / (AdcLsb * 1e3)),
            $sformatf("lowest phase current %.1f A (phase %0d), ", result.low_current,
                      result.low_phase),
            $sformatf("%0d RELEASE entries, %0d clocks in RELEASE, %0d STEP entries",
                      result.release_entries, result.release_clocks, result.step_entries)});
      if (pass == 0) begin
        with_fast.push_back(result);
        check(!result.faulted, $sformatf(
              "release at position %0d with fast mode: fault %b (adc_lost uv ov oc_total oc_phase)",
              positions[i], result.first_cause));
        check(result.overshoot_mv <= ov_mv, $sformatf(
              "release at position %0d with fast mode: overshoot %.2f mV beyond the OV level %.2f mV",
              positions[i], result.overshoot_mv, ov_mv));
      end else begin
        without_fast.push_back(result);
        check(result.release_entries == 0 && result.step_entries == 0 &&
              result.release_clocks == 0, $sformatf(
              "release at position %0d: fast mode with fast.enable at 0", positions[i]));
        if (result.faulted)
          note($sformatf("release at position %0d without fast mode: fault %b, overshoot %.2f mV is a lower bound",
                         positions[i], result.first_cause, result.overshoot_mv));
      end
      if (result.faulted) begin
        recoveries++;
        if (recoveries > MaxRecoveries) break;
        restart_after_fault("recovery after a release");
      end
      fault_expected = 1'b0;
    end
    if (recoveries > MaxRecoveries) break;
  end
  check(with_fast.size() == positions.size() && without_fast.size() == positions.size(),
        "release cases not all run after the faults");
  if (with_fast.size() != without_fast.size() || with_fast.size() == 0) return;

  print_release_table($sformatf("%.0f A releases at %0d phases, VID %0d", rated, phases, vid),
                      with_fast, without_fast);

  worst_on = 0.0;
  worst_off = 0.0;
  lowest_on = with_fast[0].low_current;
  lowest_off = without_fast[0].low_current;
  worst_cut = 100.0;
  foreach (with_fast[i]) begin
    worst_on = larger(worst_on, with_fast[i].overshoot_mv);
    worst_off = larger(worst_off, without_fast[i].overshoot_mv);
    lowest_on = smaller(lowest_on, with_fast[i].low_current);
    lowest_off = smaller(lowest_off, without_fast[i].low_current);
    cut = 100.0 * (1.0 - with_fast[i].overshoot_mv / without_fast[i].overshoot_mv);
    worst_cut = smaller(worst_cut, cut);
  end
  note($sformatf("largest overshoot: fast on %.2f mV (%.1f LSB), fast off %.2f mV (%.1f LSB), smallest cut %.1f %%",
                 worst_on, worst_on / (AdcLsb * 1e3), worst_off, worst_off / (AdcLsb * 1e3),
                 worst_cut));
  note($sformatf("lowest phase current: fast on %.1f A, fast off %.1f A", lowest_on, lowest_off));

  file = $fopen({out_dir, "/release_worst.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "phases %0d vid %0d amps %.0f", phases, vid, rated);
    $fdisplay(file, "overshoot_on_mv %.2f overshoot_on_lsb %.1f", worst_on,
              worst_on / (AdcLsb * 1e3));
    $fdisplay(file, "overshoot_off_mv %.2f overshoot_off_lsb %.1f", worst_off,
              worst_off / (AdcLsb * 1e3));
    $fdisplay(file, "smallest_cut_percent %.1f", worst_cut);
    $fdisplay(file, "low_phase_on_a %.1f low_phase_off_a %.1f", lowest_on, lowest_off);
    $fclose(file);
  end
endtask

task automatic run_release_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = name == "release_rated";
  if (found) test_release_rated();
endtask
