// Test bookkeeping, helpers and always-on checks of tb_top

localparam int TonMin = CfgDefault.dpwm.ton_min;

string test_name;
string out_dir;
int unsigned test_seed;

string fail_reason = "";
int unsigned fail_count = 0;
longint unsigned clock_count = 0;
longint unsigned cycle_limit = 4_000_000;

// Faults the running test is allowed to see
bit fault_expected = 1'b0;
bit overcurrent_expected = 1'b0;

// Stimulus random numbers, one stream per seed
int unsigned rng_state = 32'h2545_f491;

function automatic int unsigned random_range(input int unsigned high);
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state % (high + 1);
endfunction

// Check results
task automatic fail(input string reason);
  /*verilator no_inline_task*/
  fail_count++;
  if (fail_reason == "") fail_reason = reason;
  $display("%t ERROR: %s", $time, reason);
endtask

task automatic check(input bit condition, input string reason);
  /*verilator no_inline_task*/
  if (!condition) fail(reason);
endtask

task automatic note(input string text);
  /*verilator no_inline_task*/
  $display("%t %s: %s", $time, test_name, text);
endtask

// Time
task automatic wait_clocks(input longint unsigned count);
  /*verilator no_inline_task*/
  repeat (count) @(posedge clk);
endtask

task automatic wait_us(input real us);
  /*verilator no_inline_task*/
  wait_clocks(longint'(us * ClocksPerUs));
endtask

// Watchdog
always @(posedge clk) begin
  clock_count++;
  if (clock_count > cycle_limit) begin
    $display("TEST FAILED: watchdog, %0d clocks exceeded (%s)", cycle_limit,
             fail_reason == "" ? "no earlier error" : fail_reason);
    $fatal(1, "watchdog");
  end
end

// Reset and enable
task automatic assert_reset();
  /*verilator no_inline_task*/
  #1;
  rst_n = 1'b0;
endtask

// The logic leaves reset on the second edge after the pin, so its first
// clock (carrier 0) is the one seen at the second mid-clock from here
longint unsigned logic_start_clock = 0;

task automatic release_reset();
  /*verilator no_inline_task*/
  @(negedge clk);
  rst_n = 1'b1;
  logic_start_clock = clock_count + 2;
endtask

task automatic pulse_reset(input int clocks = 8);
  /*verilator no_inline_task*/
  assert_reset();
  wait_clocks(clocks);
  release_reset();
  wait_clocks(2);
endtask

task automatic set_enable(input bit value);
  /*verilator no_inline_task*/
  @(negedge clk);
  en = value;
endtask

// Waits that fail the test on time-out
task automatic wait_pgood(input longint unsigned limit, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  while (clock_count - start < limit) begin
    @(posedge clk);
    if (pgood === 1'b1) begin
      ok = 1'b1;
      return;
    end
  end
  fail($sformatf("pgood_o not high within %0d clocks", limit));
endtask

task automatic wait_state(input seq_state_e state, input longint unsigned limit, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  while (clock_count - start < limit) begin
    @(posedge clk);
    if (seq_status.state == state) begin
      ok = 1'b1;
      return;
    end
  end
  fail($sformatf("sequencer not in %s within %0d clocks", state.name(), limit));
endtask

task automatic wait_fault(input longint unsigned limit, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  while (clock_count - start < limit) begin
    @(posedge clk);
    if (fault === 1'b1) begin
      ok = 1'b1;
      return;
    end
  end
endtask

// Fault rise sampled mid-clock, to get its exact clock
task automatic wait_fault_exact(input longint unsigned limit, output bit ok,
                                output longint unsigned rise_clock);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  rise_clock = 0;
  while (clock_count - start < limit) begin
    @(negedge clk);
    if (fault === 1'b1) begin
      ok = 1'b1;
      rise_clock = clock_count;
      return;
    end
  end
endtask

// Clock of the n-th error strobe with a given code at the pins
task automatic wait_err_code(input int code, input int count, output longint unsigned strobe_clock);
  /*verilator no_inline_task*/
  int seen;
  seen = 0;
  strobe_clock = 0;
  while (seen < count && clock_count < cycle_limit) begin
    @(negedge clk);
    if (err_valid === 1'b1 && int'(err_data) == code) begin
      seen++;
      strobe_clock = clock_count;
    end
  end
endtask

task automatic wait_all_tristate(input longint unsigned limit, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  ok = 1'b0;
  while (clock_count - start < limit) begin
    @(posedge clk);
    if (pwm_oe === '0) begin
      ok = 1'b1;
      return;
    end
  end
endtask

// Soft start from the current plant state up to ON
localparam longint unsigned SoftStartClocks =
    (longint'(BootVid) << 16) / CfgDefault.ref_gen.soft_start_rate;

task automatic start_rail(output bit ok);
  /*verilator no_inline_task*/
  set_enable(1'b1);
  wait_pgood(SoftStartClocks + 20_000, ok);
endtask

// Voltages
function automatic real setpoint();
  return real'(vref) * AdcLsb;
endfunction

function automatic real boot_voltage();
  return real'(BootVid) * AdcLsb;
endfunction

// Error strobes as the front end must take them
// A pin strobe is accepted when it is the first one out of reset or comes 16
// or more clocks after the last accepted one, and it reaches the logic one
// clock later. ADC lost is due from the lost time after the last accepted
// strobe. This copy works from the pins only.
localparam int AdcLostClocks = CfgDefault.front_end.adc_lost_clocks;
localparam int FreshSkip = CfgDefault.seq.fresh_skip;

bit strobe_watching = 1'b0;
bit strobe_accepted_now = 1'b0;
longint unsigned strobe_accept_clock = 0;
int strobe_accept_code = 0;
longint unsigned strobe_accept_conversion = 0;
longint unsigned strobes_accepted = 0;
longint unsigned strobes_dropped = 0;
longint unsigned longest_strobe_gap = 0;
longint unsigned adc_lost_due_clock = 0;

// Sequencer watch: switch-on only after a fresh sample with e >= 0
// The first fresh_skip samples that arrive in SOFT_START are stale, and a
// fresh one must also have been converted after the DAC pin took the
// restarted reference. Phases still driven at entry (from SOFT_STOP) get
// ton_min plus a few clocks to wind down.
seq_state_e state_q = SEQ_OFF;
logic [NumPhases-1:0] oe_q = '0;
longint unsigned soft_start_entry = 0;
int unsigned soft_start_entries = 0;
int unsigned soft_start_arrivals = 0;
bit switch_on_allowed = 1'b0;
bit switch_on_seen = 1'b0;
int unsigned switch_on_errors = 0;

// Record of the latest soft start, for the restart tests
int unsigned switch_ons = 0;
int switch_on_vref = 0;
int unsigned switch_on_sample = 0;
int stale_codes_seen[$];
int fresh_first_code = 0;

always @(negedge clk) begin
  bit arrival;
  int arrival_code;
  longint unsigned arrival_conversion;

  arrival = strobe_accepted_now;
  arrival_code = strobe_accept_code;
  arrival_conversion = strobe_accept_conversion;
  strobe_accepted_now = 1'b0;

  if (!rst_n || clock_count < logic_start_clock) begin
    strobe_watching = 1'b0;
    state_q = SEQ_OFF;
    oe_q = '0;
    switch_on_allowed = 1'b0;
  end else begin
    // Error strobes at the pins
    if (strobe_watching && clock_count - strobe_accept_clock >= AdcLostClocks)
      adc_lost_due_clock = clock_count;
    if (err_valid === 1'b1) begin
      if (!strobe_watching || clock_count - strobe_accept_clock >= SampleSpacing) begin
        if (strobe_watching && clock_count - strobe_accept_clock > longest_strobe_gap)
          longest_strobe_gap = clock_count - strobe_accept_clock;
        strobe_watching = 1'b1;
        strobe_accepted_now = 1'b1;
        strobe_accept_clock = clock_count;
        strobe_accept_code = int'(err_data);
        strobe_accept_conversion = direct_err ? clock_count : u_adc.last_conversion_clock;
        strobes_accepted++;
      end else begin
        strobes_dropped++;
      end
    end

    // Soft-start entry
    if (seq_status.state == SEQ_SOFT_START && state_q != SEQ_SOFT_START) begin
      soft_start_entry = clock_count;
      soft_start_entries++;
      soft_start_arrivals = 0;
      switch_on_allowed = 1'b0;
      switch_on_seen = 1'b0;
      stale_codes_seen.delete();
    end

    // Samples that reach the sequencer in SOFT_START
    if (seq_status.state == SEQ_SOFT_START && arrival) begin
      soft_start_arrivals++;
      if (soft_start_arrivals <= FreshSkip) begin
        stale_codes_seen.push_back(arrival_code);
      end else begin
        if (soft_start_arrivals == FreshSkip + 1) fresh_first_code = arrival_code;
        if (arrival_conversion >= soft_start_entry + 3) begin
          if (arrival_code >= 0) switch_on_allowed = 1'b1;
          if (vref == BootVid && -arrival_code <= OvLevel) switch_on_allowed = 1'b1;
        end
      end
    end

    // Drive in SOFT_START
    if (seq_status.state == SEQ_SOFT_START) begin
      if ((pwm_oe & ~oe_q) !== '0) begin
        if (!switch_on_allowed) begin
          switch_on_errors++;
          if (switch_on_errors == 1)
            fail($sformatf(
                 "PWM driven in SOFT_START before a fresh sample with e >= 0 (vref %0d, vout %.4f V)",
                 vref,
                 u_plant.vout
                 ));
        end else if (!switch_on_seen) begin
          switch_on_seen = 1'b1;
          switch_ons++;
          switch_on_vref   = int'(vref);
          switch_on_sample = soft_start_arrivals;
        end
      end
      if (!switch_on_allowed && pwm_oe !== '0 && clock_count > soft_start_entry + TonMin + 4) begin
        switch_on_errors++;
        if (switch_on_errors == 1)
          fail($sformatf(
               "phases still driven %0d clocks after SOFT_START entry (oe %b)",
               clock_count - soft_start_entry,
               pwm_oe
               ));
      end
    end
    state_q = seq_status.state;
    oe_q = pwm_oe;
  end
end

// Plant extremes over the last 512 to 1024 clocks, to judge a fault against
localparam int WindowClocks = 512;

real window_max_error[2] = '{-1.0, -1.0};
real window_min_error[2] = '{1.0, 1.0};
real window_max_phase[2] = '{0.0, 0.0};
real window_max_total[2] = '{0.0, 0.0};
int unsigned window_age = 0;

always @(negedge clk) begin
  real e;
  window_age++;
  if (window_age >= WindowClocks) begin
    window_age = 0;
    window_max_error[1] = window_max_error[0];
    window_min_error[1] = window_min_error[0];
    window_max_phase[1] = window_max_phase[0];
    window_max_total[1] = window_max_total[0];
    window_max_error[0] = -1.0;
    window_min_error[0] = 1.0;
    window_max_phase[0] = 0.0;
    window_max_total[0] = 0.0;
  end
  e = setpoint() - u_plant.vout;
  if (e > window_max_error[0]) window_max_error[0] = e;
  if (e < window_min_error[0]) window_min_error[0] = e;
  for (int k = 0; k < NumPhases; k++)
  if (u_plant.il[k] > window_max_phase[0]) window_max_phase[0] = u_plant.il[k];
  if (u_plant.i_total > window_max_total[0]) window_max_total[0] = u_plant.i_total;
end

function automatic real larger(input real a, input real b);
  return a > b ? a : b;
endfunction

function automatic real smaller(input real a, input real b);
  return a < b ? a : b;
endfunction

// A judged fault must be explained by the plant or the stimulus
int unsigned faults_judged = 0;
int unsigned faults_by_cause[5] = '{0, 0, 0, 0, 0};

task automatic judge_fault();
  /*verilator no_inline_task*/
  fault_cause_t cause;
  real max_error;
  real min_error;
  real max_phase;
  real max_total;

  cause = prot_status.first;
  max_error = larger(window_max_error[0], window_max_error[1]);
  min_error = smaller(window_min_error[0], window_min_error[1]);
  max_phase = larger(window_max_phase[0], window_max_phase[1]);
  max_total = larger(window_max_total[0], window_max_total[1]);
  faults_judged++;
  for (int k = 0; k < 5; k++) if (cause[k]) faults_by_cause[k]++;
  note($sformatf(
       "fault %b (adc_lost uv ov oc_total oc_phase) at vout %.4f V, vref %0d, load %.1f A",
       cause,
       u_plant.vout,
       vref,
       u_plant.load_source
       ));

  if (cause == '0) fail("fault_o high with no first cause recorded");
  if (cause.uv)
    check(max_error > (UvLevel - 4) * AdcLsb, $sformatf(
          "UV without an undervoltage (largest e %.1f mV)", max_error * 1e3));
  if (cause.ov)
    check(min_error < -(OvLevel - 4) * AdcLsb, $sformatf(
          "OV without an overvoltage (smallest e %.1f mV)", min_error * 1e3));
  if (cause.oc_phase)
    check(max_phase > 29.0, $sformatf(
          "per-phase OC without the current (largest phase current %.1f A)", max_phase));
  if (cause.oc_total)
    check(max_total > 145.0, $sformatf(
          "total OC without the current (largest total %.1f A)", max_total));
  if (cause.adc_lost)
    check(adc_lost_due_clock != 0 && clock_count <= adc_lost_due_clock + 8, $sformatf(
          "ADC lost with no gap of %0d clocks between accepted strobes", AdcLostClocks));
endtask

// Faults the test did not ask for, and a record of every fault_o rise
// With fault_judged set every rise is judged by judge_fault instead.
bit fault_judged = 1'b0;
logic fault_q = 1'b0;
int unsigned fault_rises = 0;
fault_cause_t fault_rise_first = '0;

always @(posedge clk) begin
  if (rst_n && fault === 1'b1 && fault_q !== 1'b1) begin
    fault_rises++;
    fault_rise_first = prot_status.first;
    if (fault_judged) judge_fault();
    else if (!fault_expected)
      fail($sformatf(
           "unexpected fault, causes %b (adc_lost uv ov oc_total oc_phase), vout %.4f V",
           prot_status.latched,
           u_plant.vout
           ));
    if (!fault_judged && !fault_expected)
      note($sformatf("at the fault: phases %b over their level, %0d active, load %.1f A, inductor currents%s",
                     prot_status.oc_phases, u_dut.u_dpwm.active_count_i, u_plant.load_source,
                     phase_currents()));
  end
  fault_q <= fault;
end

// Compensator output inside its limits at every update
always @(posedge clk) begin
  if (rst_n && duty_valid === 1'b1) begin
    if ($isunknown(duty)) fail("duty_o unknown at a duty strobe");
    else if (int'(duty) < UMin || int'(duty) > UMax)
      fail($sformatf("duty_o %0d outside %0d..%0d", duty, UMin, UMax));
  end
end

// Total overcurrent shadow from the pins, the sum of the latest codes of driven phases
int shadow_code[NumPhases];
int unsigned shadow_total_run = 0;
int unsigned shadow_total_max_run = 0;
int unsigned shadow_phase_run[NumPhases];
int unsigned shadow_phase_max_run[NumPhases];

task automatic clear_shadow_runs();
  /*verilator no_inline_task*/
  shadow_total_max_run = 0;
  foreach (shadow_phase_max_run[k]) shadow_phase_max_run[k] = 0;
endtask

initial begin
  foreach (shadow_code[k]) begin
    shadow_code[k] = 0;
    shadow_phase_run[k] = 0;
    shadow_phase_max_run[k] = 0;
  end
end

longint unsigned shadow_total_trip_clock = 0;
longint unsigned shadow_phase_trip_clock = 0;

always @(negedge clk) begin
  int sum;
  for (int k = 0; k < NumPhases; k++) if (pwm_oe[k] !== 1'b1) shadow_code[k] = 0;
  if (rst_n && isense_valid !== '0) begin
    for (int k = 0; k < NumPhases; k++) begin
      if (isense_valid[k] === 1'b1) begin
        if (pwm_oe[k] === 1'b1) shadow_code[k] = int'(isense_data[k]);
        if (int'(isense_data[k]) > CfgDefault.prot.oc_phase_level) shadow_phase_run[k]++;
        else shadow_phase_run[k] = 0;
        if (shadow_phase_run[k] == CfgDefault.prot.oc_phase_debounce)
          shadow_phase_trip_clock = clock_count;
        if (shadow_phase_run[k] > shadow_phase_max_run[k])
          shadow_phase_max_run[k] = shadow_phase_run[k];
      end
    end
    sum = 0;
    foreach (shadow_code[k]) sum += shadow_code[k];
    if (sum > CfgDefault.prot.oc_total_level) shadow_total_run++;
    else shadow_total_run = 0;
    if (shadow_total_run == CfgDefault.prot.oc_total_debounce)
      shadow_total_trip_clock = clock_count;
    if (shadow_total_run > shadow_total_max_run) shadow_total_max_run = shadow_total_run;
  end
end

// End of test
task automatic finish_test();
  /*verilator no_inline_task*/
  bit scoreboard_ok;
  bit band_ok;

  u_scoreboard.report(scoreboard_ok);
  if (!scoreboard_ok) fail("scoreboard reports a mismatch or compared nothing");
  u_band.report(band_ok);
  if (!band_ok)
    fail($sformatf("phase current band: %0d errors, first: %s", u_band.error_count,
                   u_band.first_error));
  if (u_monitor.error_count != 0)
    fail($sformatf(
         "PWM monitor: %0d errors, first: %s", u_monitor.error_count, u_monitor.first_error));
  $display(
      "tb_top: %0d clocks, %0d pulses, shortest pulse %0d, shortest gap %0d, fast-mode clocks %0d",
      clock_count, u_monitor.pulses, u_monitor.min_pulse, u_monitor.min_gap, u_monitor.fast_clocks);
  $display("tb_top: %0d driven PWM cycles checked (%s), %0d errors", dpwm_cycles_checked,
           dpwm_strict ? "exact dither" : "either dither bit", dpwm_errors);
  $display("tb_top: canceller model since the last reset: %0d strobes, %0d bypassed, %0d reseeds, %0d corrected, %0d out of slot, largest |c| %0d",
           canceller_ref.strobes, canceller_ref.bypassed, canceller_ref.reseeds,
           canceller_ref.corrected, canceller_ref.out_of_slot, canceller_ref.largest_correction);
  $display("tb_top: pair average model since the last reset: %0d strobes, %0d averaged",
           pair_average_ref.strobes, pair_average_ref.averages);
  $display("tb_top: %0d PWM cycles expected with an on-time credit repayment", dpwm_repaid_cycles);

  if (fail_reason == "") begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED: %s", fail_reason);
    $fatal(1, "test failed");
  end
endtask

// Optional trace of the plant, +TRACE=<clocks between lines>
int trace_every = 0;
int phase_sampled_duty[NumPhases];
int trace_file = 0;

initial begin
  string dir;
  if ($value$plusargs("TRACE=%d", trace_every) && trace_every > 0) begin
    if (!$value$plusargs("OUTDIR=%s", dir)) dir = ".";
    trace_file = $fopen({dir, "/trace.txt"}, "w");
    $fdisplay(trace_file,
              "clock vref vout_mv i_total i_load oe pwm state fault active dropping duty then il trim sampled per phase");
  end
end

always @(negedge clk) begin
  string phases;
  if (trace_file != 0 && clock_count % trace_every == 0) begin
    phases = "";
    for (int k = 0; k < NumPhases; k++)
      phases = {phases, $sformatf(" %.2f %0d %0d", u_plant.il[k],
                                  int'(u_dut.u_current_balance.trims_o[k]), phase_sampled_duty[k])};
    $fdisplay(
        trace_file,
        "%0d %0d %.3f %.2f %.2f %b %b %0d %b %0d %b %0d%s",
        clock_count,
        vref,
        u_plant.vout * 1e3,
        u_plant.i_total,
        u_plant.i_load,
        pwm_oe,
        pwm,
        seq_status.state,
        fault,
        u_dut.u_dpwm.active_count_i,
        u_dut.u_current_balance.dropping_i,
        duty,
        phases
    );
  end
end

logic [NumPhases-1:0] pwm_oe_q_mid = '0;

// DPWM pulse check at the pins
// Every fully driven cycle of an active phase must start at its own cycle
// start and last exactly n clocks, with n computed from the u taken at the
// sampling point, the dither of the phase's cycle count and the final clamp.
// Without dpwm_strict the dither bit may be either value, which still checks
// the interleave, the integer part and the clamp in every test. Each strobe's
// u goes through the ripple canceller and pair average models to the duty
// register, and the balance trim of the sampling point is added to that. The
// on-time credit that a cycle repays comes from the DPWM pin model. The
// cycles around a change of the active count or a fast mode are not judged,
// because their lengths change.
localparam int DutyHistory = 4;
localparam int TrimHistory = 8;
localparam int CountSettleClocks = 2 * ClocksPerCycle;
localparam int ToffMin = CfgDefault.dpwm.toff_min;

// Guards in force, for a test that writes them
int pulse_ton_min = TonMin;
int pulse_toff_min = ToffMin;

longint unsigned duty_clock[DutyHistory];
int duty_value[DutyHistory];
bit dpwm_strict = 1'b0;
longint unsigned dpwm_cycles_checked = 0;
int unsigned dpwm_errors = 0;

longint unsigned cycle_begin[NumPhases];
int cycle_width[NumPhases];
int cycle_first_high[NumPhases];
bit cycle_clean[NumPhases];
int cycle_expect_a[NumPhases];
int cycle_expect_b[NumPhases];
bit cycle_open[NumPhases];
int trim_history[TrimHistory][NumPhases];
int count_seen = 0;
longint unsigned count_settled_clock = 0;
longint unsigned fast_seen_clock = 0;
bit fast_seen = 1'b0;

// DPWM pin model for the on-time credit, fed from the DPWM inputs at the observation points
longint unsigned dpwm_repaid_cycles = 0;
phase_mask_t dpwm_model_pwm;
phase_mask_t dpwm_model_oe;
phase_mask_t dpwm_model_phase_start;
logic dpwm_model_cycle_start;
duty_t dpwm_model_duty;

tb_dpwm_model u_dpwm_ref (
    .clk          (clk),
    .rst_n        (u_dut.u_dpwm.rst_ni),
    .cfg          (u_dut.u_dpwm.cfg_i),
    .duty_valid   (u_dut.u_dpwm.duty_valid_i),
    .duty         (u_dut.u_dpwm.duty_i),
    .trim         (u_dut.u_dpwm.trim_i),
    .active_count (u_dut.u_dpwm.active_count_i),
    .mode         (u_dut.u_dpwm.mode_i),
    .switching    (u_dut.u_dpwm.switching_i),
    .fault        (u_dut.u_dpwm.fault_i),
    .hold_low     (u_dut.u_dpwm.hold_low_i),
    .pwm          (dpwm_model_pwm),
    .oe           (dpwm_model_oe),
    .phase_start  (dpwm_model_phase_start),
    .cycle_start  (dpwm_model_cycle_start),
    .duty_register(dpwm_model_duty)
);

// Ripple canceller and pair average, fed from the DPWM inputs at the observation points
bvr_ref_model_pkg::canceller_model canceller_ref = new();
bvr_ref_model_pkg::pair_average_model pair_average_ref = new();
logic dpwm_switching;
logic dpwm_cycle_start;
logic dpwm_linear;
int dpwm_active;
int canceller_carrier = 0;
int canceller_range_errors = 0;

assign dpwm_switching = u_dut.u_dpwm.switching_i;
assign dpwm_cycle_start = u_dut.u_dpwm.cycle_start_o;
assign dpwm_linear = u_dut.u_fast_seq.mode_o == MODE_LINEAR;
assign dpwm_active = int'(u_dut.u_dpwm.active_count_i);

initial begin
  foreach (duty_clock[i]) begin
    duty_clock[i] = 0;
    duty_value[i] = 0;
  end
  foreach (cycle_open[k]) cycle_open[k] = 1'b0;
end

function automatic int bit_reverse4(input int value);
  return ((value & 1) << 3) | ((value & 2) << 1) | ((value & 4) >> 1) | ((value & 8) >> 3);
endfunction

function automatic int pulse_count(input int v, input int cycle, input int dither_mode,
                                  input int repayment);
  int n;
  if (dither_mode == 0) n = (v >> DutyFracW) + (((v & 15) > bit_reverse4(cycle & 15)) ? 1 : 0);
  else if (dither_mode == 1) n = v >> DutyFracW;
  else n = (v >> DutyFracW) + ((v & 15) != 0 ? 1 : 0);
  n -= repayment;
  if (n <= 0) return 0;
  if (n < pulse_ton_min) return pulse_ton_min;
  if (n > ClocksPerCycle - pulse_toff_min) return ClocksPerCycle - pulse_toff_min;
  return n;
endfunction

function automatic int trimmed_duty(input int u, input int trim);
  int v;
  v = u + trim;
  if (v < 0) return 0;
  if (v > (1 << DutyW) - 1) return (1 << DutyW) - 1;
  return v;
endfunction

// Latest u taken before a given clock
function automatic int duty_before(input longint unsigned clock);
  longint unsigned best;
  int value;
  best  = 0;
  value = 0;
  for (int i = 0; i < DutyHistory; i++) begin
    if (duty_clock[i] < clock && duty_clock[i] >= best && duty_clock[i] != 0) begin
      best  = duty_clock[i];
      value = duty_value[i];
    end
  end
  return value;
endfunction

always @(negedge clk) begin
  longint unsigned since;
  longint unsigned cycle;
  bit judge;
  int active;
  int offset;
  int sampled_duty;
  int repayment;

  if (!rst_n || clock_count < logic_start_clock) begin
    canceller_ref.reset();
    pair_average_ref.reset();
    canceller_carrier = 0;
  end else begin
    if (dpwm_cycle_start === 1'b1) canceller_carrier = 0;
    else canceller_carrier = (canceller_carrier + 1) % ClocksPerCycle;
    canceller_ref.tick(dpwm_switching === 1'b1, dpwm_active, canceller_carrier,
                       duty_valid === 1'b1, int'(duty));
    pair_average_ref.tick(dpwm_switching === 1'b1, dpwm_active, dpwm_linear === 1'b1,
                          duty_valid === 1'b1, canceller_ref.u_out);
    if (!canceller_ref.range_ok && canceller_range_errors++ == 0)
      fail("canceller model estimate left its specified range");
  end

  if (!rst_n) begin
    foreach (cycle_open[k]) cycle_open[k] = 1'b0;
    foreach (duty_clock[i]) duty_clock[i] = 0;
  end else if (clock_count >= logic_start_clock) begin
    if (duty_valid === 1'b1) begin
      for (int i = DutyHistory - 1; i > 0; i--) begin
        duty_clock[i] = duty_clock[i-1];
        duty_value[i] = duty_value[i-1];
      end
      duty_clock[0] = clock_count;
      duty_value[0] = pair_average_ref.duty;
    end

    for (int k = 0; k < NumPhases; k++) begin
      trim_history[clock_count%TrimHistory][k] = int'(u_dut.u_current_balance.trims_o[k]);
    end
    // Cycles that overlap a fast mode, or start within toff_min of its end,
    // are not judged, because the exit and the off-time guard reshape them
    if (u_dut.u_fast_seq.mode_o != MODE_LINEAR) begin
      fast_seen = 1'b1;
      fast_seen_clock = clock_count;
    end

    active = int'(u_dut.u_dpwm.active_count_i);
    if (active != count_seen) begin
      count_seen = active;
      count_settled_clock = clock_count + CountSettleClocks;
      foreach (cycle_open[k]) cycle_open[k] = 1'b0;
    end
    for (int k = 0; k < active; k++) begin
      offset = PhaseOffsetTable[active][k];
      since  = clock_count - logic_start_clock;

      // A decision in the cycle-start clock shows at the pins one clock later
      if (since >= offset + 1 && (since - offset - 1) % ClocksPerCycle == 0) begin
        judge = cycle_open[k] && cycle_clean[k];
        if (judge) begin
          dpwm_cycles_checked++;
          if (!((cycle_width[k] == cycle_expect_a[k] || cycle_width[k] == cycle_expect_b[k]) &&
                (cycle_width[k] == 0 || cycle_first_high[k] == 0))) begin
            dpwm_errors++;
            if (dpwm_errors <= 5)
              fail($sformatf(
                   "phase %0d cycle at clock %0d: pulse %0d clocks from offset %0d, expected %0d or %0d",
                   k,
                   cycle_begin[k],
                   cycle_width[k],
                   cycle_first_high[k],
                   cycle_expect_a[k],
                   cycle_expect_b[k]
                   ));
          end
        end
        cycle = (since - offset - 1) / ClocksPerCycle;
        cycle_open[k] = clock_count >= count_settled_clock;
        cycle_clean[k] = pwm_oe_q_mid[k] === 1'b1 &&
            !(fast_seen && clock_count <= fast_seen_clock + pulse_toff_min + 1);
        cycle_begin[k] = clock_count;
        cycle_width[k] = 0;
        cycle_first_high[k] = -1;
        // The phase samples u four clocks before its cycle start, which is
        // five clocks before the pin rises here
        sampled_duty = trimmed_duty(duty_before(clock_count - 4),
                                    trim_history[(clock_count-5)%TrimHistory][k]);
        phase_sampled_duty[k] = sampled_duty;
        repayment = u_dpwm_ref.repayment_of[k];
        if (repayment != 0) dpwm_repaid_cycles++;
        if (dpwm_strict) begin
          cycle_expect_a[k] = pulse_count(sampled_duty, int'(cycle), 0, repayment);
          cycle_expect_b[k] = cycle_expect_a[k];
        end else begin
          // Loose: either dither bit
          cycle_expect_a[k] = pulse_count(sampled_duty, 0, 1, repayment);
          cycle_expect_b[k] = pulse_count(sampled_duty, 0, 2, repayment);
        end
      end

      if (cycle_open[k]) begin
        if (pwm_oe[k] !== 1'b1 || fault !== 1'b0 || u_dut.u_fast_seq.mode_o != MODE_LINEAR)
          cycle_clean[k] = 1'b0;
        if (pwm[k] === 1'b1) begin
          if (cycle_first_high[k] < 0) cycle_first_high[k] = int'(clock_count - cycle_begin[k]);
          cycle_width[k]++;
        end
      end
    end
    pwm_oe_q_mid = pwm_oe;
  end
end
