// Test tasks of tb_top, selected by +TEST=<name>

localparam real RampClocksPerCode = 65536.0 / CfgDefault.ref_gen.soft_start_rate;
localparam real StopClocksPerCode = 65536.0 / CfgDefault.ref_gen.soft_stop_rate;

// Clocks from the deciding pin strobe to fault_o at the pin: one to the latch
// and one to the pin register, plus one for the raw stage of error samples and
// three for the adder tree of the total
localparam int CurrentToFault = 2;
localparam int ErrorToFault = 3;
localparam int TotalToFault = 5;
localparam int LostToFault = 2;

// The pin starts high, so the first reset of a run falls 1 ps in. A fall in
// the same time step as the initial value is no edge in Verilator.
task automatic start_reset();
  /*verilator no_inline_task*/
  if ($time == 0) assert_reset();
  else rst_n = 1'b0;
endtask

// Common start: reset with en low and an idle plant
task automatic begin_test(input longint unsigned limit);
  /*verilator no_inline_task*/
  cycle_limit = limit;
  en = 1'b0;

  start_reset();
  wait_clocks(8);
  release_reset();
  wait_clocks(4);
endtask

// Vout window check over a number of clocks, against the DAC voltage
task automatic track_output(input longint unsigned clocks, input real window, input string what);
  /*verilator no_inline_task*/
  real worst;
  real diff;
  worst = 0.0;
  repeat (clocks) begin
    @(negedge clk);
    diff = u_plant.vout - setpoint();
    if (diff < 0.0) diff = -diff;
    if (diff > worst) worst = diff;
  end
  note($sformatf("%s: worst |vout - vref| %.2f mV", what, worst * 1e3));
  check(worst <= window, $sformatf(
        "%s: vout off the reference by %.2f mV (limit %.1f)", what, worst * 1e3, window * 1e3));
endtask

task automatic check_fault_state(input bit hold_low, input string what);
  /*verilator no_inline_task*/
  // A pulse may run out its minimum on time before the fault state shows
  wait_clocks(TonMin + 3);
  if (hold_low)
    check(pwm_oe === '1 && pwm === '0, $sformatf(
          "%s: phases not held low (oe %b pwm %b)", what, pwm_oe, pwm));
  else check(pwm_oe === '0, $sformatf("%s: phases not tri-stated (oe %b)", what, pwm_oe));
endtask

// Clear by toggling en, then restart to ON
task automatic clear_and_restart(input longint unsigned clear_limit, input string what);
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned start;
  set_enable(1'b0);
  start = clock_count;
  while (fault === 1'b1 && clock_count - start < clear_limit) @(posedge clk);
  check(fault === 1'b0, $sformatf("%s: clear not granted within %0d clocks", what, clear_limit));
  wait_clocks(4);
  check(seq_status.state == SEQ_OFF, $sformatf("%s: sequencer not in OFF after the clear", what));
  fault_expected = 1'b0;
  start_rail(ok);
  check(ok, $sformatf("%s: rail did not restart", what));
  wait_us(20);
  check(fault === 1'b0, $sformatf("%s: fault after the restart", what));
endtask

// Plant self-test, driven by the testbench with the DUT held off
task automatic test_plant_open_loop();
  /*verilator no_inline_task*/
  localparam int OnClocks = 35;
  localparam real Load = 60.0;
  real duty_ratio;
  real v_expected;
  real v_sum;
  real v_min;
  real v_max;
  real i_min;
  real i_max;
  real ripple_expected;
  real phase_ripple_expected;
  real v_avg;
  real residual;
  int code_expected;
  int position;
  real current;
  longint unsigned count;

  begin_test(200_000);
  duty_ratio = real'(OnClocks) / real'(ClocksPerCycle);
  v_expected = duty_ratio * u_plant.vin - Load / NumPhases * u_plant.dcr[0];
  phase_ripple_expected = (u_plant.vin - v_expected - Load / NumPhases * u_plant.dcr[0])
                        / u_plant.inductance * OnClocks * ClockSeconds;
  u_plant.set_load(Load);
  u_plant.set_output(v_expected);

  // Start each phase on its own steady-state ripple, so the phases share evenly
  @(negedge clk);
  for (int k = 0; k < NumPhases; k++) begin
    position = int'((clock_count + 1 - 64 * k) % ClocksPerCycle);
    if (position < OnClocks) current = -0.5 + real'(position) / OnClocks;
    else current = 0.5 - real'(position - OnClocks) / (ClocksPerCycle - OnClocks);
    u_plant.set_phase_current(k, Load / NumPhases + current * phase_ripple_expected);
  end
  u_plant.override_oe = '1;
  u_plant.override_on = 1'b1;
  u_plant.reset_ledger();

  fork
    forever begin
      for (int k = 0; k < NumPhases; k++)
      u_plant.override_pwm[k] = ((clock_count + 1 - 64 * k) % ClocksPerCycle) < OnClocks;
      @(negedge clk);
    end
  join_none

  wait_us(40);

  // Average and ripple over whole switching periods
  v_sum = 0.0;
  v_min = 10.0;
  v_max = -10.0;
  i_min = 1e3;
  i_max = -1e3;
  count = 0;
  repeat (40 * ClocksPerCycle) begin
    @(negedge clk);
    v_sum += u_plant.vout;
    count++;
    if (count > 39 * ClocksPerCycle) begin
      if (u_plant.vout < v_min) v_min = u_plant.vout;
      if (u_plant.vout > v_max) v_max = u_plant.vout;
      if (u_plant.il[0] < i_min) i_min = u_plant.il[0];
      if (u_plant.il[0] > i_max) i_max = u_plant.il[0];
    end
  end
  v_avg = v_sum / count;

  // One phase on at a time here, so the summed ripple is set by the on interval
  ripple_expected = (u_plant.vin - NumPhases * v_expected) / u_plant.inductance
                  * OnClocks * ClockSeconds * u_plant.esr;
  residual = u_plant.ledger_residual() / u_plant.energy_in;

  note($sformatf(
       "average %.3f mV (expected %.3f), output ripple %.3f mV p-p (expected %.3f)",
       v_avg * 1e3,
       v_expected * 1e3,
       (v_max - v_min) * 1e3,
       ripple_expected * 1e3
       ));
  note($sformatf(
       "phase 0 ripple %.3f A p-p (expected %.3f), energy residual %.4f %%",
       i_max - i_min,
       phase_ripple_expected,
       residual * 100.0
       ));
  check(v_avg > v_expected - 1e-3 && v_avg < v_expected + 1e-3, "plant average output off");
  check((v_max - v_min) > 0.85 * ripple_expected && (v_max - v_min) < 1.15 * ripple_expected,
        "plant output ripple off");
  check(
      (i_max - i_min) > 0.97 * phase_ripple_expected &&
        (i_max - i_min) < 1.03 * phase_ripple_expected,
      "plant phase ripple off");
  check(residual < 2e-3 && residual > -2e-3, "plant energy ledger does not balance");

  // Current sense reads the phase average, the DAC is at 0 so the ADC clamps low
  code_expected = int'(Load / NumPhases / 0.125);
  for (int k = 0; k < NumPhases; k++)
    check(u_isense.last_code[k] >= code_expected - 3 && u_isense.last_code[k] <= code_expected + 3,
          $sformatf(
          "current sense of phase %0d reads %0d, expected %0d",
          k,
          u_isense.last_code[k],
          code_expected
          ));
  check(u_adc.last_code == -256, $sformatf("ADC code %0d, expected clamp at -256", u_adc.last_code
        ));

  disable fork;
  u_plant.override_on = 1'b0;
endtask

// Soft start to ON and soft stop back to OFF
// Below about 0.19 V the wanted pulse is shorter than ton_min, and the clamp
// gives the same 8-count pulse for u from 16 to 128, so the loop stalls while
// the integrator crosses that flat zone. Tracking is judged tightly only above
// 0.3 V and loosely below.
localparam int LinearCode = 480;
localparam longint SoftStartRate = CfgDefault.ref_gen.soft_start_rate;
localparam longint SoftStopRate = CfgDefault.ref_gen.soft_stop_rate;
localparam longint FirstStepClocks = ((longint'(1) << 16) + SoftStartRate - 1) / SoftStartRate;
localparam real TrackLinear = 15e-3;
localparam real TrackLow = 50e-3;

task automatic test_soft_start();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned first_code_clock;
  longint unsigned target_clock;
  longint unsigned pgood_clock;
  longint unsigned en_low_clock;
  longint unsigned pgood_low_clock;
  longint unsigned stop_start_clock;
  longint unsigned zero_clock;
  longint unsigned ramp_clocks;
  real expected_ramp;
  real worst;
  real worst_low;
  real diff;
  int ramp_errors;
  int last_code;
  longint step;

  begin_test(450_000);
  u_plant.set_load(2.0);
  set_enable(1'b1);

  // Reference ramp and output tracking
  first_code_clock = 0;
  target_clock = 0;
  pgood_clock = 0;
  worst = 0.0;
  worst_low = 0.0;
  ramp_errors = 0;
  last_code = 0;
  while (pgood_clock == 0 && clock_count < 200_000) begin
    @(negedge clk);
    if (vref != 0 && first_code_clock == 0) first_code_clock = clock_count;
    if (vref != last_code) begin
      // r = rate * n from entry, so code k first shows at n = ceil(k * 2^16 / rate)
      step = ((longint'(vref) << 16) + SoftStartRate - 1) / SoftStartRate;
      if (int'(vref) != last_code + 1 || clock_count != first_code_clock - FirstStepClocks + step)
        ramp_errors++;
      last_code = int'(vref);
    end
    if (vref == BootVid && target_clock == 0) target_clock = clock_count;
    if (pgood === 1'b1) pgood_clock = clock_count;
    if (pwm_oe !== '0) begin
      diff = u_plant.vout - setpoint();
      if (diff < 0.0) diff = -diff;
      if (vref > LinearCode && diff > worst) worst = diff;
      if (diff > worst_low) worst_low = diff;
    end
    check(fault === 1'b0, "fault during soft start");
  end
  check(pgood_clock != 0, "pgood_o never rose");
  check(seq_status.state == SEQ_ON, "pgood_o high outside ON");
  check(ramp_errors == 0, $sformatf("%0d soft-start codes off their exact clock", ramp_errors));
  expected_ramp = (BootVid - 1) * RampClocksPerCode;
  ramp_clocks   = target_clock - first_code_clock;
  note($sformatf(
       "ramp 1 to %0d in %0d clocks (expected %.0f), pgood %0d clocks after target",
       BootVid,
       ramp_clocks,
       expected_ramp,
       longint'(pgood_clock) - longint'(target_clock)
       ));
  note($sformatf(
       "worst |vout - vref| while switching: %.2f mV, above %0d: %.2f mV",
       worst_low * 1e3,
       LinearCode,
       worst * 1e3
       ));
  check(
      real'(ramp_clocks) > expected_ramp - RampClocksPerCode - 4 &&
        real'(ramp_clocks) < expected_ramp + RampClocksPerCode + 4,
      "soft-start ramp rate off");
  check(pgood_clock + 4 >= target_clock && pgood_clock <= target_clock + 8,
        "pgood_o not aligned with the reference reaching target");
  check(worst < TrackLinear, "output does not follow the soft-start reference above 0.3 V");
  check(worst_low < TrackLow, "output does not follow the soft-start reference");

  track_output(30 * ClocksPerUs, 10e-3, "ON at the boot VID");

  // Soft stop
  set_enable(1'b0);
  en_low_clock = clock_count;
  pgood_low_clock = 0;
  stop_start_clock = 0;
  zero_clock = 0;
  worst = 0.0;
  worst_low = 0.0;
  ramp_errors = 0;
  last_code = BootVid;
  while (zero_clock == 0 && clock_count - en_low_clock < 140_000) begin
    @(negedge clk);
    if (pgood === 1'b0 && pgood_low_clock == 0) pgood_low_clock = clock_count;
    if (vref < BootVid && stop_start_clock == 0) stop_start_clock = clock_count;
    if (vref != last_code) begin
      // r = target - rate * n, so code target - k first shows at n = floor((k - 1) * 2^16 / rate) + 1
      step = ((longint'(BootVid - vref - 1) << 16) / SoftStopRate) + 1;
      if (int'(vref) != last_code - 1 || clock_count != stop_start_clock - 1 + step) ramp_errors++;
      last_code = int'(vref);
    end
    if (vref == 0) zero_clock = clock_count;
    if (vref > 160) begin
      check(pwm_oe !== '0, "phases stopped switching during the soft stop");
      diff = u_plant.vout - setpoint();
      if (diff < 0.0) diff = -diff;
      if (vref > LinearCode && diff > worst) worst = diff;
      if (diff > worst_low) worst_low = diff;
    end
  end
  check(zero_clock != 0, "reference did not reach 0 in the soft stop");
  ramp_clocks   = zero_clock - stop_start_clock;
  expected_ramp = (BootVid - 1) * StopClocksPerCode;
  note($sformatf(
       "pgood fell %0d clocks after en, ramp down in %0d clocks (expected %.0f)",
       pgood_low_clock - en_low_clock,
       ramp_clocks,
       expected_ramp
       ));
  note($sformatf(
       "worst |vout - vref| in the soft stop above 0.1 V: %.2f mV, above %0d: %.2f mV",
       worst_low * 1e3,
       LinearCode,
       worst * 1e3
       ));
  check(pgood_low_clock - en_low_clock <= 6, "pgood_o did not fall at once");
  check(ramp_errors == 0, $sformatf("%0d soft-stop codes off their exact clock", ramp_errors));
  check(
      real'(ramp_clocks) > expected_ramp - StopClocksPerCode - 4 &&
        real'(ramp_clocks) < expected_ramp + StopClocksPerCode + 4,
      "soft-stop ramp rate off");
  check(worst < TrackLinear, "output does not follow the soft-stop reference above 0.3 V");
  check(worst_low < TrackLow, "output does not follow the soft-stop reference");

  wait_all_tristate(TonMin + 64, ok);
  check(ok, "phases not tri-stated after the reference reached 0");
  wait_clocks(4);
  check(seq_status.state == SEQ_OFF, "sequencer not in OFF after the soft stop");
endtask

// Target 2: average output over 1,000 switching cycles
task automatic test_steady_state();
  /*verilator no_inline_task*/
  bit ok;
  int phases;
  real load;
  real v_sum;
  real v_avg;
  real error_lsb;
  longint unsigned count;
  int file;

  if (!$value$plusargs("LOAD=%f", load)) load = 5.0;
  begin_test(1_000_000);

  // Populated count with phase management off, so it is the active count
  if ($value$plusargs("PHASES=%d", phases)) begin
    set_phase_management(1'b0);
    set_populated(phases);
  end

  u_plant.set_load(load > 5.0 ? 5.0 : load);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  if (load > 5.0) begin
    u_plant.set_load(load, 2.0);
    wait_us((load - 5.0) / 2.0);
  end
  wait_us(150);

  note("load line not built yet, so the setpoint is the DAC voltage");
  v_sum = 0.0;
  count = 0;
  repeat (1000 * ClocksPerCycle) begin
    @(negedge clk);
    check(vref == BootVid, "reference moved during the measurement");
    v_sum += u_plant.vout - setpoint();
    count++;
  end
  v_avg = v_sum / count;
  error_lsb = v_avg / AdcLsb;
  note($sformatf(
       "load %.1f A: average vout - setpoint %.4f mV (%.3f LSB) over 1000 cycles",
       load,
       v_avg * 1e3,
       error_lsb
       ));
  file = $fopen({out_dir, "/steady_state.txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "load_a %.1f", load);
    $fdisplay(file, "average_error_mv %.4f", v_avg * 1e3);
    $fdisplay(file, "average_error_lsb %.4f", error_lsb);
    $fclose(file);
  end
  check(error_lsb >= -1.0 && error_lsb <= 1.0, $sformatf(
        "average output error %.3f LSB outside +-1 LSB", error_lsb));
endtask

// Start into a pre-biased output below the target
task automatic test_prebias_start();
  /*verilator no_inline_task*/
  bit ok;
  real prebias;
  real v_min;
  longint unsigned oe_clock;
  real vref_at_oe;

  prebias = 0.5;
  begin_test(300_000);
  u_plant.set_output(prebias);
  set_enable(1'b1);
  v_min = prebias;
  oe_clock = 0;
  while (pgood !== 1'b1 && clock_count < 200_000) begin
    @(negedge clk);
    if (u_plant.vout < v_min) v_min = u_plant.vout;
    if (pwm_oe !== '0 && oe_clock == 0) begin
      oe_clock   = clock_count;
      vref_at_oe = setpoint();
    end
  end
  check(pgood === 1'b1, "pgood_o never rose");
  note(
      $sformatf(
      "first drive at vref %.4f V, lowest vout %.4f V (pre-bias %.3f V)", vref_at_oe, v_min, prebias
      ));
  check(vref_at_oe > prebias - 5e-3, "phases driven before the reference reached the pre-bias");
  check(v_min > prebias - 5e-3, "pre-biased output discharged by more than 5 mV");
  track_output(20 * ClocksPerUs, 10e-3, "ON after pre-biased start");
endtask

// Stale samples across a restart
// Every strobe from now until the sequencer has skipped its fresh_skip
// arrivals in SOFT_START reads 0 or +1, as a sample converted against the old
// reference would. Later strobes carry the real conversion again.
localparam int StaleQueue = 12;
localparam longint unsigned StaleWaitLimit = 4000;

task automatic send_stale_codes();
  /*verilator no_inline_task*/
  int unsigned entries;
  entries = soft_start_entries;
  for (int n = 0; n < StaleQueue; n++) u_adc.override_next(n % 2);
  fork
    begin
      longint unsigned start;
      start = clock_count;
      while (!(soft_start_entries > entries && soft_start_arrivals >= FreshSkip) &&
             clock_count - start < StaleWaitLimit)
      @(negedge clk);
      u_adc.cancel_overrides();
      if (clock_count - start >= StaleWaitLimit)
        fail("stale codes: no SOFT_START entry with its skipped samples");
    end
  join_none
endtask

// Switch-on after stale samples: the skipped ones were stale, the first fresh
// one was real, and the phases started only once the reference reached the output
task automatic check_stale_restart(input int unsigned entries, input int unsigned ons,
                                   input real v_start, input string what);
  /*verilator no_inline_task*/
  string codes;
  bit stale_ok;

  codes = "";
  stale_ok = stale_codes_seen.size() == FreshSkip;
  foreach (stale_codes_seen[n]) begin
    codes = {codes, $sformatf(" %0d", stale_codes_seen[n])};
    if (stale_codes_seen[n] != 0 && stale_codes_seen[n] != 1) stale_ok = 1'b0;
  end
  note($sformatf(
       "%s: skipped codes%s, first fresh code %0d, switch-on at vref %0d (%.4f V) after sample %0d",
       what,
       codes,
       fresh_first_code,
       switch_on_vref,
       real'(switch_on_vref) * AdcLsb,
       switch_on_sample
       ));
  check(soft_start_entries == entries + 1, $sformatf("%s: not exactly one SOFT_START entry", what));
  check(stale_ok, $sformatf("%s: the skipped samples did not all carry stale codes", what));
  check(fresh_first_code < 0, $sformatf("%s: first fresh sample is not the real error", what));
  check(switch_ons == ons + 1, $sformatf("%s: no judged switch-on", what));
  check(switch_on_sample > FreshSkip, $sformatf("%s: switch-on before a fresh sample", what));
  check(real'(switch_on_vref) * AdcLsb > v_start - 5e-3, $sformatf(
        "%s: phases driven before the reference reached the output", what));
endtask

// Restart after a partial soft stop
task automatic test_restart_partial_stop();
  /*verilator no_inline_task*/
  bit ok;
  real v_restart;
  real v_min;
  real i_min;
  int unsigned entries;
  int unsigned ons;

  begin_test(500_000);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(10);

  set_enable(1'b0);
  while (vref > 800) @(negedge clk);
  wait_clocks(200);

  // Samples converted before the ramp restarts read about 0, as for an output
  // that tracks exactly, so that a switch-on on a stale sample cannot hide
  // behind the tracking lag
  entries = soft_start_entries;
  ons = switch_ons;
  send_stale_codes();
  set_enable(1'b1);
  v_restart = u_plant.vout;
  v_min = v_restart;
  i_min = 0.0;
  note($sformatf("en back high at vref %0d, vout %.4f V", vref, v_restart));

  while (pgood !== 1'b1 && clock_count < 480_000) begin
    @(negedge clk);
    if (u_plant.vout < v_min) v_min = u_plant.vout;
    if (u_plant.i_total < i_min) i_min = u_plant.i_total;
  end
  check(pgood === 1'b1, "pgood_o never rose after the restart");
  check_stale_restart(entries, ons, v_restart, "restart");
  note($sformatf("lowest vout %.4f V, most negative total inductor current %.1f A", v_min, i_min));
  check(v_min > v_restart - 10e-3, "output collapsed during the restart");
  check(i_min > -20.0, "reverse current dump during the restart");
  track_output(20 * ClocksPerUs, 10e-3, "ON after the restart");
endtask

// Enable held high through a reset in ON
task automatic test_enable_through_reset();
  /*verilator no_inline_task*/
  bit ok;
  real v_reset;
  real v_min;
  int unsigned entries;
  int unsigned ons;

  begin_test(400_000);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(10);

  // The DAC here follows vref_o at once, so we make the strobes up to the
  // last skipped one read about 0, as samples taken before the reset would
  entries = soft_start_entries;
  ons = switch_ons;
  send_stale_codes();
  assert_reset();
  v_reset = u_plant.vout;
  wait_clocks(16);
  release_reset();
  v_min = v_reset;
  while (pgood !== 1'b1 && clock_count < 380_000) begin
    @(negedge clk);
    if (u_plant.vout < v_min) v_min = u_plant.vout;
  end
  check(pgood === 1'b1, "pgood_o never rose after the reset");
  check_stale_restart(entries, ons, v_reset, "restart after the reset");
  note($sformatf("vout at reset %.4f V, lowest after %.4f V", v_reset, v_min));
  check(v_min > v_reset - 10e-3, "output collapsed after the reset");

  // Switching restarts at the target here, with every inductor starting from
  // zero at its own cycle start, so the output takes a bump on the way to ON
  track_output(100 * ClocksPerUs, 60e-3, "first 100 us of ON after the reset");
  track_output(20 * ClocksPerUs, 10e-3, "ON after the reset");
endtask

// First ADC strobe 5 us after reset
task automatic test_late_adc_start();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned release_clock;
  longint unsigned first_strobe;

  cycle_limit = 300_000;
  u_adc.late_start_clocks = 5 * ClocksPerUs;
  en = 1'b1;
  start_reset();
  wait_clocks(8);
  release_reset();
  release_clock = clock_count;
  first_strobe  = 0;
  while (first_strobe == 0 && clock_count - release_clock < 10 * ClocksPerUs) begin
    @(negedge clk);
    if (err_valid === 1'b1) first_strobe = clock_count;
  end
  note($sformatf("first ADC strobe %0d clocks after reset release", first_strobe - release_clock));
  check(first_strobe - release_clock >= 5 * ClocksPerUs, "ADC started early");
  check(fault === 1'b0, "fault before the first ADC strobe");
  start_rail(ok);
  check(ok, "rail did not reach ON after a late ADC start");
endtask

// Start into an output held beyond the OV level
// A light load lets the output decay while the phases are off, so the
// sequence can go on even when the phases are not held low.
task automatic test_ov_start_beyond();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned target_clock;
  longint unsigned fault_clock;
  longint unsigned release_clock;
  logic [NumPhases-1:0] oe_before;
  real v_tristate;

  begin_test(600_000);
  u_plant.set_load(2.0);
  u_plant.force_output(1'b1, 1.0);
  fault_expected = 1'b1;
  set_enable(1'b1);
  while (vref != BootVid && clock_count < 200_000) @(negedge clk);
  target_clock = clock_count;
  check(pwm_oe === '0, "phases driven before OV with the output held above target");
  wait_fault(4 * SampleSpacing * 4, ok);
  fault_clock = clock_count;
  check(ok, "OV did not latch with the output held 200 mV above target");
  note($sformatf("fault %0d clocks after the reference reached target", fault_clock - target_clock
       ));
  check(prot_status.latched.ov && prot_status.first.ov, "first latched cause is not OV");
  check_fault_state(1'b1, "OV start");

  // Clear refused while the output is still held
  set_enable(1'b0);
  wait_clocks(400);
  check(fault === 1'b1, "clear granted while the OV condition persists");
  check(pwm_oe === '1 && pwm === '0, "phases not held low while OV persists");

  // Release the output, the hold-low pulls it in and the phases then tri-state
  u_plant.force_output(1'b0);
  release_clock = clock_count;
  v_tristate = 0.0;
  oe_before = pwm_oe;
  while (fault === 1'b1 && clock_count - release_clock < 300 * ClocksPerUs) begin
    @(negedge clk);
    if (pwm_oe === '0 && oe_before !== '0 && v_tristate == 0.0) v_tristate = u_plant.vout;
    oe_before = pwm_oe;
  end
  if (v_tristate == 0.0)
    note($sformatf(
         "phases never driven in the fault, fault cleared %0d clocks after the release",
         clock_count - release_clock
         ));
  else
    note($sformatf(
         "tri-stated at vout %.4f V, fault cleared %0d clocks after the release",
         v_tristate,
         clock_count - release_clock
         ));
  check(fault === 1'b0, "clear not granted after the OV condition ended");
  check(v_tristate < boot_voltage() + (OvClearLevel + 8) * AdcLsb,
        "phases tri-stated before the output came inside the OV clear level");
  clear_and_restart(1000, "OV start");
endtask

// Start into an output held above target but inside the OV level
task automatic test_ov_start_inside();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned target_clock;
  longint unsigned oe_clock;

  begin_test(400_000);
  u_plant.force_output(1'b1, 0.85);
  set_enable(1'b1);
  while (vref != BootVid && clock_count < 200_000) @(negedge clk);
  target_clock = clock_count;
  while (pwm_oe === '0 && clock_count - target_clock < 2000) @(negedge clk);
  oe_clock = clock_count;
  check(pwm_oe !== '0, "switching did not start after the reference reached target");
  note($sformatf("switching started %0d clocks after target", oe_clock - target_clock));
  u_plant.force_output(1'b0);
  wait_pgood(2000, ok);
  check(ok, "pgood_o not high after switch-on at target");
  wait_us(150);
  track_output(20 * ClocksPerUs, 10e-3, "ON after start above target");
endtask

// Error ADC pinned at full scale while ON
task automatic test_adc_pinned(input int code);
  /*verilator no_inline_task*/
  bit ok;
  bit is_ov;
  longint unsigned pin_clock;
  int duty_high;
  int duty_low;
  longint unsigned fast_before;

  is_ov = code < 0;
  begin_test(600_000);
  u_plant.set_load(10.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  fault_expected = 1'b1;
  u_adc.pin(1'b1, code);
  pin_clock = clock_count;
  fast_before = u_monitor.fast_clocks;
  duty_high = 0;
  duty_low = UMax;
  ok = 1'b0;
  while (!ok && clock_count - pin_clock < 20 * SampleSpacing) begin
    @(negedge clk);
    if (duty_valid === 1'b1) begin
      if (int'(duty) > duty_high) duty_high = int'(duty);
      if (int'(duty) < duty_low) duty_low = int'(duty);
    end
    ok = fault === 1'b1;
  end
  check(ok, $sformatf("no fault with the ADC pinned at %0d", code));
  note($sformatf("duty range while pinned: %0d to %0d", duty_low, duty_high));
  // A pinned-high error looks like the largest load step, so STEP may hold u
  // below u_max until UV latches
  if (!is_ov)
    check(duty_high == UMax || u_monitor.fast_clocks > fast_before,
          "neither u_max nor fast mode with the error pinned high");
  note($sformatf(
       "fault %0d clocks after pinning at %0d, causes %b",
       clock_count - pin_clock,
       code,
       prot_status.latched
       ));
  if (is_ov) check(prot_status.first.ov && !prot_status.first.uv, "first cause is not OV");
  else check(prot_status.first.uv && !prot_status.first.ov, "first cause is not UV");
  check_fault_state(is_ov, "ADC pinned");
  wait_us(2);
  if (is_ov) check(pwm_oe === '1 && pwm === '0, "phases not held low while pinned low");

  u_adc.pin(1'b0);
  if (is_ov) begin
    wait_all_tristate(2000, ok);
    check(ok, "phases not tri-stated once the ADC read the real output");
  end
  clear_and_restart(100 * ClocksPerUs, "ADC pinned");
endtask

// Per-phase overcurrent, one below and at the debounce count
task automatic test_prot_oc_phase();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned fault_clock;
  localparam int Phase = 3;
  int debounce;
  int offset;

  // The share term of the balance answers the first high sample at once and
  // pulls the phase far below 0 A, so the offset is twice the sense span. Every
  // offset sample then reads 255 for any current above -31.875 A.
  debounce = CfgDefault.prot.oc_phase_debounce;
  offset   = 2 * 255;
  begin_test(600_000);
  u_plant.set_load(20.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  clear_shadow_runs();
  u_isense.add_offset(Phase, offset, debounce - 1);
  wait_clocks(6 * ClocksPerCycle);
  note($sformatf("longest run above the level on phase %0d: %0d", Phase, shadow_phase_max_run[Phase]
       ));
  check(shadow_phase_max_run[Phase] == debounce - 1, "stimulus did not give debounce - 1 samples");
  check(fault === 1'b0, "per-phase OC latched one sample below its debounce");

  // Phase 3 back near its share before the second run
  wait_us(40);
  clear_shadow_runs();
  fault_expected = 1'b1;
  overcurrent_expected = 1'b1;
  u_isense.add_offset(Phase, offset, debounce);
  wait_fault_exact(6 * ClocksPerCycle, ok, fault_clock);
  check(ok, "per-phase OC did not latch at its debounce count");
  check(shadow_phase_max_run[Phase] == debounce, "stimulus did not give debounce samples");
  note($sformatf(
       "fault_o %0d clocks after the deciding current strobe", fault_clock - shadow_phase_trip_clock
       ));
  check(fault_clock - shadow_phase_trip_clock == CurrentToFault, "per-phase OC latency off");
  check(prot_status.first.oc_phase && prot_status.oc_phases == (8'd1 << Phase), $sformatf(
        "wrong cause record %b, phases %b", prot_status.first, prot_status.oc_phases));
  check_fault_state(1'b0, "per-phase OC");
  clear_and_restart(100, "per-phase OC");
endtask

// Total overcurrent: a wave of offsets that keeps the sum above the level for a known count
task automatic total_oc_wave(input int phases, input int offset);
  /*verilator no_inline_task*/
  while (!(isense_valid[NumPhases-1] === 1'b1)) @(posedge clk);
  @(posedge clk);
  for (int k = 0; k < phases; k++) u_isense.add_offset(k, offset, 1);
endtask

task automatic test_prot_oc_total();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned fault_clock;
  int debounce;
  int boost;

  // At 20 A each phase reads about 20 codes. The boost keeps every boosted
  // sample just under the per-phase level, and six of them take the total
  // past its level while five do not, so six boosted phases give three
  // evaluations above the level and seven give four.
  debounce = CfgDefault.prot.oc_total_debounce;
  boost = int'(CfgDefault.prot.oc_phase_level) - 21;
  begin_test(600_000);
  u_plant.set_load(20.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  clear_shadow_runs();
  total_oc_wave(6, boost);
  wait_clocks(3 * ClocksPerCycle);
  note($sformatf("longest run of total above the level: %0d", shadow_total_max_run));
  check(shadow_total_max_run == debounce - 1, "stimulus did not give debounce - 1 evaluations");
  check(fault === 1'b0, "total OC latched one evaluation below its debounce");

  clear_shadow_runs();
  fault_expected = 1'b1;
  overcurrent_expected = 1'b1;
  total_oc_wave(7, boost);
  wait_fault_exact(3 * ClocksPerCycle, ok, fault_clock);
  check(ok, "total OC did not latch at its debounce count");
  check(shadow_total_max_run == debounce, "stimulus did not give debounce evaluations");
  note($sformatf(
       "fault_o %0d clocks after the deciding current strobe", fault_clock - shadow_total_trip_clock
       ));
  check(fault_clock - shadow_total_trip_clock == TotalToFault, "total OC latency off");
  check(prot_status.first.oc_total && !prot_status.first.oc_phase, $sformatf(
        "wrong cause record %b", prot_status.first));
  check_fault_state(1'b0, "total OC");
  clear_and_restart(100, "total OC");
endtask

// Overvoltage through injected codes
task automatic test_prot_ov();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned strobe_clock;
  longint unsigned fault_clock;
  int level;

  level = -(OvLevel + 1);
  begin_test(600_000);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  u_adc.override_next(level, CfgDefault.prot.ov_debounce - 1);
  wait_clocks(20 * SampleSpacing);
  u_adc.override_next(level);
  u_adc.override_next(-OvLevel);
  u_adc.override_next(level);
  wait_clocks(20 * SampleSpacing);
  check(fault === 1'b0, "OV latched below its debounce count or at its level");

  fault_expected = 1'b1;
  u_adc.override_next(level, CfgDefault.prot.ov_debounce);
  wait_err_code(level, CfgDefault.prot.ov_debounce, strobe_clock);
  wait_fault_exact(8 * SampleSpacing, ok, fault_clock);
  check(ok, "OV did not latch at its debounce count");
  note($sformatf("fault_o %0d clocks after the deciding error strobe", fault_clock - strobe_clock));
  check(fault_clock - strobe_clock == ErrorToFault, "OV latency off");
  check(prot_status.first.ov, $sformatf("wrong cause record %b", prot_status.first));
  check(pwm_oe === '1, $sformatf("phases not all driven when OV latched (oe %b)", pwm_oe));

  // The next real sample is inside the clear level and ends the hold
  while (err_valid !== 1'b1) begin
    @(negedge clk);
    if (err_valid !== 1'b1)
      check(pwm_oe === '1, $sformatf(
            "OV hold ended before a sample inside the clear level (oe %b)", pwm_oe));
  end
  strobe_clock = clock_count;
  check(-int'(err_data) < OvClearLevel,
        "sample after the injected ones is not inside the clear level");
  wait_clocks(ErrorToFault - 1);
  @(negedge clk);
  check(pwm_oe === '1 && pwm === '0, "phases not held low up to the end of the OV hold");
  @(negedge clk);
  check(pwm_oe === '0, $sformatf(
        "phases not tri-stated %0d clocks after the clearing sample", clock_count - strobe_clock));
  clear_and_restart(100, "OV");
endtask

// Undervoltage through injected codes
task automatic test_prot_uv();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned strobe_clock;
  longint unsigned fault_clock;
  int level;
  int debounce;

  level = UvLevel + 1;
  debounce = CfgDefault.prot.uv_debounce;
  begin_test(600_000);
  u_plant.set_load(5.0);

  // The injected codes jump by 200 LSB with no real load step behind them,
  // so STEP would build real surplus current and trip OV. Fast mode is
  // turned off to keep this test on the UV detector alone.
  reg_write(AddrFastEnable, 16'h0000);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  u_adc.override_next(level, debounce - 1);
  wait_us(30);
  u_adc.override_next(level, debounce / 2);
  u_adc.override_next(UvLevel);
  u_adc.override_next(level, debounce / 2);
  wait_us(30);
  check(fault === 1'b0, "UV latched below its debounce count or at its level");

  fault_expected = 1'b1;
  u_adc.override_next(level, debounce);
  wait_err_code(level, debounce, strobe_clock);
  wait_fault_exact(4 * SampleSpacing, ok, fault_clock);
  check(ok, "UV did not latch at its debounce count");
  note($sformatf("fault_o %0d clocks after the deciding error strobe", fault_clock - strobe_clock));
  check(fault_clock - strobe_clock == ErrorToFault, "UV latency off");
  check(prot_status.first.uv, $sformatf("wrong cause record %b", prot_status.first));
  check_fault_state(1'b0, "UV");
  clear_and_restart(100, "UV");
endtask

// ADC lost: a 63-clock gap passes, a stop latches on the 64th clock
task automatic test_prot_adc_lost();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned last_strobe;
  longint unsigned fault_clock;
  int lost_clocks;

  lost_clocks = CfgDefault.front_end.adc_lost_clocks;
  begin_test(600_000);
  u_plant.set_load(5.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  // Gap of one below the limit, from pin strobe to pin strobe
  @(negedge clk);
  while (err_valid !== 1'b1) @(negedge clk);
  last_strobe = clock_count;
  u_adc.strobes_stopped = 1'b1;
  while (clock_count < last_strobe + lost_clocks - 2) @(negedge clk);
  u_adc.inject(u_adc.pending_code);
  @(negedge clk);
  check(err_valid === 1'b1 && clock_count == last_strobe + lost_clocks - 1,
        "injected strobe not placed 63 clocks after the last one");
  u_adc.strobes_stopped = 1'b0;
  wait_clocks(10 * SampleSpacing);
  check(fault === 1'b0, "ADC lost latched after a 63-clock gap");

  // Strobes stop for good
  fault_expected = 1'b1;
  @(negedge clk);
  while (err_valid !== 1'b1) @(negedge clk);
  last_strobe = clock_count;
  u_adc.strobes_stopped = 1'b1;
  while (fault !== 1'b1 && clock_count < last_strobe + 4 * lost_clocks) @(negedge clk);
  fault_clock = clock_count;
  note($sformatf("fault_o high %0d clocks after the last strobe", fault_clock - last_strobe));
  check(fault === 1'b1, "ADC lost did not latch");
  check(fault_clock == last_strobe + lost_clocks + LostToFault,
        "ADC lost not latched on the 64th clock after the last strobe");
  check(prot_status.first.adc_lost, $sformatf("wrong cause record %b", prot_status.first));
  check_fault_state(1'b0, "ADC lost");

  // The clear waits for strobes to come back
  set_enable(1'b0);
  wait_clocks(500);
  check(fault === 1'b1, "clear granted while the ADC is still lost");
  u_adc.strobes_stopped = 1'b0;
  clear_and_restart(200, "ADC lost");
endtask

// Reset in mid-pulse while ON, or in the middle of a soft start
task automatic test_reset_mid_pulse();
  /*verilator no_inline_task*/
  bit ok;
  begin_test(500_000);
  u_plant.set_load(20.0);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(10);

  @(negedge clk);
  while (!(pwm[2] === 1'b1)) @(negedge clk);
  wait_clocks(3);
  check(pwm[2] === 1'b1, "phase 2 not in a pulse at the reset");
  assert_reset();
  #10;
  check(pwm === '0 && pwm_oe === '0 && vref === '0 && pgood === 1'b0 && fault === 1'b0,
        "outputs not at reset values at once");
  wait_clocks(10);
  release_reset();
  start_rail(ok);
  check(ok, "rail did not restart after the reset");
  track_output(20 * ClocksPerUs, 10e-3, "ON after the reset");
endtask

task automatic test_reset_mid_soft_start();
  /*verilator no_inline_task*/
  bit ok;
  begin_test(400_000);
  u_plant.set_load(2.0);
  set_enable(1'b1);
  while (vref < 640) @(negedge clk);
  check(pwm_oe !== '0, "not switching in the middle of the soft start");
  assert_reset();
  #10;
  check(pwm === '0 && pwm_oe === '0 && vref === '0 && pgood === 1'b0,
        "outputs not at reset values at once");
  wait_clocks(10);
  release_reset();
  wait_pgood(SoftStartClocks + 20_000, ok);
  check(ok, "rail did not restart after the reset");
  track_output(20 * ClocksPerUs, 10e-3, "ON after the reset");
endtask

// Samples in the first clock after reset ends
task automatic test_reset_first_clock();
  /*verilator no_inline_task*/
  bit ok;
  int unsigned rises;
  begin_test(200_000);
  direct_err = 1'b1;
  direct_isense = 1'b1;

  // Error and current samples in the first clock
  assert_reset();
  wait_clocks(4);
  release_reset();
  @(posedge clk);
  @(posedge clk);
  direct_err_valid <= 1'b1;
  direct_err_data <= 9'sd5;
  direct_isense_valid <= 8'h01;
  direct_isense_data[0] <= 8'd20;
  @(posedge clk);
  direct_err_valid <= 1'b0;
  direct_isense_valid <= '0;
  @(negedge clk);
  check(raw_valid === 1'b1 && raw_data === 9'sd5,
        "error sample of the first clock after reset not accepted");
  wait_clocks(20);
  check(fault === 1'b0 && !$isunknown({pwm, pwm_oe, vref, pgood, fault}),
        "fault or X after samples in the first clock");

  // Over-level current samples from the first clock on, as many as the
  // debounce, latch per-phase OC, which shows that the first one was
  // counted. With en low the sequencer clears the fault at once (no phase
  // is driven), so we look for the pulse.
  fault_expected = 1'b1;
  overcurrent_expected = 1'b1;
  rises = fault_rises;
  assert_reset();
  wait_clocks(4);
  release_reset();
  @(posedge clk);
  for (int n = 0; n < CfgDefault.prot.oc_phase_debounce; n++) begin
    @(posedge clk);
    direct_isense_valid   <= 8'h01;
    direct_isense_data[0] <= 8'(CfgDefault.prot.oc_phase_level + 1);
    @(posedge clk);
    direct_isense_valid <= '0;
    wait_clocks(20);
  end
  check(fault_rises == rises + 1 && fault_rise_first.oc_phase,
        "current sample of the first clock after reset not counted");
  overcurrent_expected = 1'b0;

  direct_err = 1'b0;
  direct_isense = 1'b0;
  clear_and_restart(100, "first clock after reset");
endtask

// Random plant state and stimulus on a fixed seed
// Load steps, ramps and en toggles are mixed with pin resets at random
// moments, error strobes that break the 16-clock spacing and ADC stalls below
// the lost time. Once per run the rail is driven into a real fault (an
// overload beyond the total OC level on even seeds, an ADC stall beyond the
// lost time on odd ones), and every fault on the way is judged against the
// plant and the stimulus.
localparam longint unsigned RandomRunClocks = 1_300_000;
localparam real OverloadSlew = 10.0;

int unsigned random_resets = 0;
int unsigned random_injected = 0;
int unsigned random_stalls = 0;

task automatic wait_rail_or_fault(input longint unsigned limit, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  while (!ok && clock_count - start < limit) begin
    @(negedge clk);
    ok = pgood === 1'b1 || fault === 1'b1;
  end
endtask

// Next accepted error strobe at the pins
// The clock comes from the pin model, which may be seen one clock late here.
task automatic wait_accepted_strobe(output longint unsigned strobe_clock);
  /*verilator no_inline_task*/
  longint unsigned previous;
  previous = strobe_accept_clock;
  @(negedge clk);
  while (strobe_accept_clock == previous) @(negedge clk);
  strobe_clock = strobe_accept_clock;
endtask

// Strobes stop for a number of slots, so the gap is one slot more
task automatic stall_adc(input int slots, output longint unsigned last_strobe);
  /*verilator no_inline_task*/
  wait_accepted_strobe(last_strobe);
  u_adc.strobes_stopped = 1'b1;
  repeat (slots * SampleSpacing + SampleSpacing / 2) @(negedge clk);
  u_adc.strobes_stopped = 1'b0;
endtask

task automatic random_stall();
  /*verilator no_inline_task*/
  longint unsigned last_strobe;
  longint unsigned gap;
  int slots;

  slots = 1 + random_range(1);
  stall_adc(slots, last_strobe);
  while (strobe_accept_clock == last_strobe && fault !== 1'b1) @(negedge clk);
  gap = strobe_accept_clock - last_strobe;
  random_stalls++;
  check(gap == (slots + 1) * SampleSpacing && gap < AdcLostClocks, $sformatf(
        "short ADC stall gave a gap of %0d clocks", gap));
endtask

// Extra strobes 1 to 15 clocks after an accepted one, all to be dropped
task automatic random_spacing_errors();
  /*verilator no_inline_task*/
  longint unsigned strobe_clock;
  int first;
  int second;
  int count;
  int gaps;

  gaps = 1 + random_range(3);
  repeat (gaps) begin
    first  = 1 + random_range(SampleSpacing - 3);
    second = first + 1 + random_range(SampleSpacing - 2 - first);
    count  = 1 + random_range(1);
    wait_accepted_strobe(strobe_clock);
    while (clock_count < strobe_clock + first - 1) @(negedge clk);
    u_adc.inject(int'(random_range(511)) - 256);
    random_injected++;
    if (count > 1) begin
      while (clock_count < strobe_clock + second - 1) @(negedge clk);
      u_adc.inject(int'(random_range(511)) - 256);
      random_injected++;
    end
  end
endtask

// Reset pin at a random point of the switching cycle. With en still high the
// rail must come back by itself.
task automatic random_reset();
  /*verilator no_inline_task*/
  bit ok;
  wait_clocks(random_range(ClocksPerCycle - 1));
  random_resets++;
  note($sformatf(
       "reset in %s at vout %.3f V, load %.1f A",
       seq_status.state.name(),
       u_plant.vout,
       u_plant.load_source
       ));
  send_stale_codes();
  assert_reset();
  wait_clocks(1 + random_range(40));
  release_reset();
  wait_rail_or_fault(SoftStartClocks + 20_000, ok);
  check(ok, "rail did not come back after a reset");
endtask

task automatic random_enable_toggle();
  /*verilator no_inline_task*/
  longint unsigned low_clocks;
  longint unsigned reset_at;

  low_clocks = random_range(100 * ClocksPerUs) + 5 * ClocksPerUs;
  reset_at   = random_range(2) == 0 ? random_range(int'(low_clocks)) : low_clocks;
  set_enable(1'b0);
  if (reset_at < low_clocks) begin
    wait_clocks(reset_at);
    random_resets++;
    note($sformatf("reset in %s with en low at vout %.3f V", seq_status.state.name(), u_plant.vout
         ));
    pulse_reset(1 + random_range(40));
    wait_clocks(low_clocks - reset_at);
  end else begin
    wait_clocks(low_clocks);
  end
  send_stale_codes();
  set_enable(1'b1);
endtask

// The planned fault of the run
task automatic random_fault(input bit overload, inout real load);
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned last_strobe;
  longint unsigned fault_clock;
  int unsigned rises;
  int slots;
  real target;

  rises = fault_rises;
  if (overload) begin
    target = 190.0 + real'(random_range(20));
    note($sformatf("overload to %.0f A from %.1f A", target, load));
    overcurrent_expected = 1'b1;
    u_plant.set_load(target, OverloadSlew);
    load = target;
    wait_fault(SoftStartClocks + 40_000, ok);
    @(negedge clk);
    overcurrent_expected = 1'b0;
    check(ok, "no fault with the load beyond the total OC level");
    check(fault_rise_first.oc_total || fault_rise_first.oc_phase, $sformatf(
          "overload gave first cause %b", fault_rise_first));
  end else begin
    slots = 4 + random_range(3);
    note($sformatf("ADC stall of %0d clocks", (slots + 1) * SampleSpacing));
    wait_accepted_strobe(last_strobe);
    u_adc.strobes_stopped = 1'b1;
    fault_clock = 0;
    repeat (slots * SampleSpacing + SampleSpacing / 2) begin
      @(negedge clk);
      if (fault === 1'b1 && fault_clock == 0) fault_clock = clock_count;
    end
    u_adc.strobes_stopped = 1'b0;
    check(fault_clock != 0, "no fault with the ADC stalled beyond the lost time");
    check(fault_rise_first.adc_lost, $sformatf("ADC stall gave first cause %b", fault_rise_first));
    check(fault_clock == last_strobe + AdcLostClocks + LostToFault, $sformatf(
          "ADC lost at the pin %0d clocks after the last strobe", fault_clock - last_strobe));
  end
  check(fault_rises == rises + 1, "the planned fault did not rise exactly once");
endtask

// Clear by en low, bring an overload back in range, restart
task automatic random_recover(inout real load);
  /*verilator no_inline_task*/
  longint unsigned start;
  set_enable(1'b0);
  start = clock_count;
  while (fault === 1'b1 && clock_count - start < 300 * ClocksPerUs) @(negedge clk);
  check(fault === 1'b0, "fault not cleared 300 us after en fell");
  if (load > 120.0) begin
    load = real'(random_range(40));
    u_plant.set_load(load);
  end
  wait_us(5);
  send_stale_codes();
  set_enable(1'b1);
endtask

task automatic test_random();
  /*verilator no_inline_task*/
  real load;
  real target;
  real slew;
  int events;
  longint unsigned hold;
  longint unsigned fault_event_clock;
  bit fault_event_overload;
  bit fault_event_done;
  string fault_event_name;
  string causes;

  begin_test(1_700_000);
  fault_judged = 1'b1;
  u_plant.set_output(real'(random_range(700)) * 1e-3);
  for (int k = 0; k < NumPhases; k++)
    u_plant.set_phase_current(k, real'(int'(random_range(160)) - 80) * 0.1);
  for (int k = 0; k < NumPhases; k++) u_plant.dcr[k] = (0.4 + 0.01 * random_range(20)) * 1e-3;
  u_adc.strobe_phase = random_range(SampleSpacing - 1);
  load = real'(random_range(40));
  u_plant.set_load(load);
  fault_event_clock = 150_000 + random_range(850_000);
  fault_event_overload = test_seed % 2 == 0;
  fault_event_name = fault_event_overload ? "overload" : "long ADC stall";
  note($sformatf(
       "start: vout %.3f V, load %.1f A, ADC strobe phase %0d, %s at clock %0d",
       u_plant.vc,
       load,
       u_adc.strobe_phase,
       fault_event_name,
       fault_event_clock
       ));

  set_enable(1'b1);
  events = 0;
  fault_event_done = 1'b0;
  while (clock_count < RandomRunClocks) begin
    hold = 20 * ClocksPerUs + random_range(180 * ClocksPerUs);
    repeat (hold) begin
      @(negedge clk);
      if (fault === 1'b1) break;
    end

    if (fault === 1'b1) begin
      random_recover(load);
      continue;
    end

    events++;
    if (!fault_event_done && clock_count >= fault_event_clock) begin
      fault_event_done = 1'b1;
      random_fault(fault_event_overload, load);
      continue;
    end

    case (random_range(
        15
    ))
      0, 1: random_enable_toggle();
      2, 3, 4: begin
        // Step, at most 40 A at once
        target = load + real'(int'(random_range(80)) - 40);
        if (target < 0.0) target = 0.0;
        if (target > 120.0) target = 120.0;
        u_plant.set_load(target);
        load = target;
      end
      5, 6, 7: begin
        target = real'(random_range(120));
        slew   = 0.5 + real'(random_range(195)) * 0.1;
        u_plant.set_load(target, slew);
        load = target;
      end
      8, 9: random_reset();
      10, 11, 12: random_spacing_errors();
      default: random_stall();
    endcase
  end

  causes = $sformatf(
      "%0d %0d %0d %0d %0d",
      faults_by_cause[4],
      faults_by_cause[3],
      faults_by_cause[2],
      faults_by_cause[1],
      faults_by_cause[0]
  );
  note($sformatf(
       "%0d events, %0d resets, %0d short ADC stalls, final load %.1f A",
       events,
       random_resets,
       random_stalls,
       load
       ));
  note($sformatf(
       "%0d error strobes injected, %0d dropped at the pins, %0d dropped by the scoreboard model",
       random_injected,
       strobes_dropped,
       u_scoreboard.dropped_total
       ));
  note($sformatf(
       "%0d faults seen and judged, first causes adc_lost uv ov oc_total oc_phase: %s",
       faults_judged,
       causes
       ));
  check(fault_event_done, "the run ended before its planned fault");
  check(faults_judged >= 1, "no fault judged");
  check(strobes_dropped == random_injected && u_scoreboard.dropped_total == random_injected,
        "not every injected strobe broke the spacing");
endtask

// Test groups of this file, each dispatched from its own branch
task automatic run_start_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "plant_open_loop": test_plant_open_loop();
    "soft_start": test_soft_start();
    "dpwm_dither": begin
      // Soft start and stop sweep u through both clamp edges and the dither
      dpwm_strict = 1'b1;
      test_soft_start();
      check(dpwm_cycles_checked > 1000, "too few PWM cycles checked");
    end
    "steady_state": test_steady_state();
    "prebias_start": test_prebias_start();
    "restart_partial_stop": test_restart_partial_stop();
    "enable_through_reset": test_enable_through_reset();
    "late_adc_start": test_late_adc_start();
    default: found = 1'b0;
  endcase
endtask

task automatic run_prot_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "ov_start_beyond": test_ov_start_beyond();
    "ov_start_inside": test_ov_start_inside();
    "adc_pinned_high": test_adc_pinned(255);
    "adc_pinned_low": test_adc_pinned(-256);
    "prot_oc_phase": test_prot_oc_phase();
    "prot_oc_total": test_prot_oc_total();
    "prot_ov": test_prot_ov();
    "prot_uv": test_prot_uv();
    "prot_adc_lost": test_prot_adc_lost();
    default: found = 1'b0;
  endcase
endtask

task automatic run_reset_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "reset_mid_pulse": test_reset_mid_pulse();
    "reset_mid_soft_start": test_reset_mid_soft_start();
    "reset_first_clock": test_reset_first_clock();
    default: found = 1'b0;
  endcase
endtask

task automatic run_random_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = name == "random";
  if (found) test_random();
endtask

// Each group runs in its own fork branch. Only the branch that knows the
// name takes time, the others return at once. The balance branch goes first
// because it sets predict_on before its case and clears it again.
task automatic run_test(input string name);
  /*verilator no_inline_task*/
  bit in_balance;
  bit in_start;
  bit in_prot;
  bit in_reset;
  bit in_random;
  bit in_regs;
  bit in_fast;
  bit in_whole;
  bit in_release;
  bit in_loop;
  bit in_vid_rise;
  bit in_rise;
  int unsigned claims;

  fork
    run_balance_test(name, in_balance);
    run_start_test(name, in_start);
    run_prot_test(name, in_prot);
    run_reset_test(name, in_reset);
    run_random_test(name, in_random);
    run_regs_test(name, in_regs);
    run_fast_test(name, in_fast);
    run_whole_test(name, in_whole);
    run_release_test(name, in_release);
    run_loop_test(name, in_loop);
    run_vid_rise_test(name, in_vid_rise);
    run_rise_test(name, in_rise);
  join

  claims = in_balance + in_start + in_prot + in_reset + in_random + in_regs + in_fast + in_whole +
           in_release + in_loop + in_vid_rise + in_rise;
  if (claims == 0) fail($sformatf("unknown test %s", name));
  if (claims > 1) fail($sformatf("test %s is known to %0d groups", name, claims));
endtask
