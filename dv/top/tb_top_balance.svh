// Balance, load-line and phase-management tests of tb_top

localparam real NominalDcr = 0.5e-3;
localparam real PhaseLsb = 0.125;

// Settings as the design holds them, kept by write_setting
bvr_cfg_t cfg_shadow = CfgDefault;

// Observation points
phase_count_t active_seen;
logic dropping_seen;
trim_array_t trims_seen;
isense_array_t latest_seen;
logic total_valid_seen;
isense_sum_t total_seen;
avp_t avp_seen;

assign active_seen = u_dut.u_dpwm.active_count_i;
assign dropping_seen = u_dut.u_current_balance.dropping_i;
assign trims_seen = u_dut.u_current_balance.trims_o;
assign latest_seen = u_dut.u_current_balance.isense_latest_o;
assign total_valid_seen = u_dut.u_current_balance.total_valid_o;
assign total_seen = u_dut.u_current_balance.total_o;
assign avp_seen = u_dut.u_load_line.avp_offset_o;

function automatic int observed_active();
  return int'(active_seen);
endfunction

function automatic bit observed_dropping();
  return dropping_seen === 1'b1;
endfunction

// Fast response
fast_mode_e mode_seen;
fast_status_t fast_status_seen;

assign mode_seen = u_dut.u_fast_seq.mode_o;
assign fast_status_seen = u_dut.u_fast_seq.status_o;

function automatic fast_mode_e observed_mode();
  return mode_seen;
endfunction

function automatic bit observed_frozen();
  return mode_seen != MODE_LINEAR || fast_status_seen.lockout === 1'b1;
endfunction

function automatic int avp_code();
  return int'(avp_seen);
endfunction

// Models of the trims, the AVP code and the count, fed from the pins
// Every clock from the logic's first clock out of reset, at mid-clock, the
// observation points are compared with the models and then the models take
// that clock's inputs. Only the tests here turn them on, because the shadow
// of the settings follows write_setting alone.
bvr_balance_model_pkg::balance_model balance_ref = new();
bvr_balance_model_pkg::load_line_model line_ref = new();
bvr_balance_model_pkg::phase_mgr_model phase_ref = new();

bit predict_on = 1'b0;
longint unsigned predict_clocks = 0;
int predict_errors = 0;
int trim_errors = 0;
int total_errors = 0;
int avp_errors = 0;
int count_errors = 0;
longint unsigned trim_changes = 0;
int avp_changes = 0;

// Mean of the active trims after each pass
typedef struct {
  longint unsigned due;
  int n;
  bit clean;
} mean_check_t;

mean_check_t mean_checks[$];
int mean_checked = 0;
int mean_errors = 0;
real mean_worst = 0.0;
int trim_largest = 0;

task automatic predict_error(input string what);
  /*verilator no_inline_task*/
  predict_errors++;
  if (predict_errors <= 10) fail(what);
endtask

always @(negedge clk) begin
  bvr_balance_model_pkg::balance_in_t bin;
  bvr_balance_model_pkg::phase_in_t pin;
  bit cycle_start_now;
  int expected;
  real mean;
  int passes_before;
  trim_array_t trims_now;
  int model_latest[NumPhases];
  int model_trims[NumPhases];
  bit model_total_valid;
  int model_total;

  if (predict_on && (!rst_n || clock_count < logic_start_clock)) begin
    balance_ref.reset();
    line_ref.reset();
    phase_ref.reset();
    mean_checks.delete();
  end else if (predict_on) begin
    cycle_start_now = ((clock_count - logic_start_clock) % ClocksPerCycle) == 0;
    trims_now = trims_seen;

    // Model outputs in one call, because every read through a handle costs a reference count
    balance_ref.outputs(model_latest, model_trims, model_total_valid, model_total);

    // Compare this clock
    predict_clocks++;
    for (int k = 0; k < NumPhases; k++) begin
      if (int'(latest_seen[k]) != model_latest[k]) begin
        total_errors++;
        predict_error($sformatf(
                      "latest code of phase %0d is %0d, model %0d", k, latest_seen[k],
                      model_latest[k]));
      end
      if (int'(trims_now[k]) != model_trims[k]) begin
        trim_errors++;
        predict_error($sformatf(
                      "trim of phase %0d is %0d, model %0d (N %0d)", k, trims_now[k],
                      model_trims[k], active_seen));
      end
    end
    if (total_valid_seen !== model_total_valid ||
        (model_total_valid && int'(total_seen) != model_total)) begin
      total_errors++;
      predict_error($sformatf(
                    "total strobe %b with %0d, model %b with %0d", total_valid_seen, total_seen,
                    model_total_valid, model_total));
    end
    if (int'(avp_seen) != line_ref.avp) begin
      avp_errors++;
      predict_error($sformatf("AVP offset %0d, model %0d", avp_seen, line_ref.avp));
    end
    if (PHASE_MGMT) begin
      pin.cfg = cfg_shadow.phase;
      pin.populated = int'(cfg_shadow.dpwm.populated);
      pin.state = seq_status.state;
      expected = phase_ref.active(pin);
      if (int'(active_seen) != expected || dropping_seen !== phase_ref.dropping) begin
        count_errors++;
        predict_error($sformatf(
                      "active count %0d dropping %b, model %0d %b", active_seen, dropping_seen,
                      expected, phase_ref.dropping));
      end
    end else if (int'(active_seen) != int'(cfg_shadow.dpwm.populated) || dropping_seen !== 1'b0) begin
      count_errors++;
      predict_error($sformatf("active count %0d without phase management", active_seen));
    end

    // Mean of the active trims, eight clocks after a clean pass
    while (mean_checks.size() > 0 && mean_checks[0].due <= clock_count) begin
      if (mean_checks[0].due == clock_count && mean_checks[0].clean &&
          mean_checks[0].n == int'(active_seen)) begin
        mean = 0.0;
        for (int k = 0; k < mean_checks[0].n; k++) mean += real'(trims_now[k]);
        mean = mean / mean_checks[0].n;
        mean_checked++;
        if ((mean < 0.0 ? -mean : mean) > mean_worst) mean_worst = (mean < 0.0 ? -mean : mean);
        if (mean > 1.0 || mean < -1.0) begin
          mean_errors++;
          predict_error($sformatf("mean of %0d active trims is %.3f duty LSB", mean_checks[0].n,
                                  mean));
        end
      end
      void'(mean_checks.pop_front());
    end
    for (int k = 0; k < NumPhases; k++) begin
      if (int'(trims_now[k]) > trim_largest) trim_largest = int'(trims_now[k]);
      if (-int'(trims_now[k]) > trim_largest) trim_largest = -int'(trims_now[k]);
    end

    // Models take this clock
    bin.cfg = cfg_shadow.balance;
    bin.state = seq_status.state;
    bin.cycle_start = cycle_start_now;
    bin.n = int'(active_seen);
    bin.dropping = dropping_seen === 1'b1;
    bin.fast = observed_mode() != MODE_LINEAR;
    bin.isense_valid = isense_valid;
    for (int k = 0; k < NumPhases; k++) bin.isense[k] = int'(isense_data[k]);
    bin.driven = pwm_oe;

    pin.cfg = cfg_shadow.phase;
    pin.populated = int'(cfg_shadow.dpwm.populated);
    pin.state = seq_status.state;
    pin.cycle_start = cycle_start_now;
    pin.total_valid = model_total_valid;
    pin.total = model_total;
    pin.isense_valid = isense_valid;
    for (int k = 0; k < NumPhases; k++) pin.isense[k] = int'(isense_data[k]);
    pin.set_all = observed_mode() == MODE_STEP;
    pin.freeze = observed_frozen();
    pin.duty_valid = duty_valid === 1'b1;
    pin.duty = int'(duty);
    pin.vref = int'(u_dut.u_compensator.vref_i);
    pin.kff = int'(cfg_shadow.comp.kff);
    pin.fast_enable = cfg_shadow.fast.enable;

    line_ref.tick(model_total_valid, model_total, cfg_shadow.load_line);
    if (PHASE_MGMT) phase_ref.tick(pin);
    passes_before = balance_ref.passes_done;
    balance_ref.tick(bin);
    if (balance_ref.passes_done != passes_before)
      mean_checks.push_back('{
          due: clock_count + bvr_balance_model_pkg::PassLatency + 1,
          n: bin.n,
          clean: !balance_ref.pass_saturated && !bin.dropping
      });
  end
end

task automatic report_prediction(input string what);
  /*verilator no_inline_task*/
  note($sformatf(
       "%s: models compared over %0d clocks, %0d passes, %0d trim means checked (worst %.3f), largest |trim| %0d",
       what,
       predict_clocks,
       balance_ref.passes_done,
       mean_checked,
       mean_worst,
       trim_largest
       ));
  note($sformatf(
       "%s: mismatches: trims %0d, latest and total %0d, AVP %0d, count %0d",
       what,
       trim_errors,
       total_errors,
       avp_errors,
       count_errors
       ));
endtask

// Pulse cadence and coverage at the pins
// Every rise of a phase that stayed driven since its last rise must sit at
// its offset for the active count before or after the latest change, and no
// stretch between two rises of any phase may pass the spacing of the two
// counts. Any fast mode at the pins counts as an entry.
bit cadence_on = 1'b0;
int cadence_errors = 0;
int cadence_reports = 0;
longint unsigned cadence_rises = 0;
longint unsigned cadence_start = 0;
longint unsigned last_rise[NumPhases];
bit driven_since_rise[NumPhases];
longint unsigned last_any_rise = 0;
longint unsigned widest_gap = 0;
int count_now = NumPhases;
int count_before = NumPhases;
longint unsigned count_change_clock = 0;
int count_changes = 0;
int count_low = NumPhases;
int count_high = 0;
int fast_entries = 0;
bit fast_q = 1'b0;
longint unsigned linear_from = 0;
int step_count_start = 0;
int release_count_start = 0;
logic [NumPhases-1:0] high_q = '0;
logic [NumPhases-1:0] drive_q = '0;

// Tri-state of a phase while it still carries current
int tristate_events = 0;
int tristate_hot = 0;
real tristate_worst = 0.0;
int last_width[NumPhases];

initial begin
  foreach (last_rise[k]) begin
    last_rise[k] = 0;
    driven_since_rise[k] = 1'b0;
    last_width[k] = 0;
  end
end

task automatic cadence_error(input string what);
  /*verilator no_inline_task*/
  cadence_errors++;
  if (cadence_reports < 8) begin
    cadence_reports++;
    fail(what);
  end
endtask

function automatic int rise_position(input longint unsigned clock);
  return int'((clock - logic_start_clock - 1) % ClocksPerCycle);
endfunction

// A phase whose on-window a fast mode covered rises where the fast mode
// ended, inside its window, so such a rise counts as in its slot
function automatic bit rise_in_slot(input int position, input int slot);
  int late;
  late = (position - slot + ClocksPerCycle) % ClocksPerCycle;
  return late == 0 || clock_count - linear_from <= longint'(late) + 2;
endfunction

function automatic int spacing_of(input int count);
  return (ClocksPerCycle + count - 1) / count;
endfunction

task automatic cadence_reset();
  /*verilator no_inline_task*/
  cadence_errors = 0;
  cadence_reports = 0;
  cadence_rises = 0;
  cadence_start = clock_count;
  widest_gap = 0;
  last_any_rise = 0;
  count_changes = 0;
  count_low = count_now;
  count_high = count_now;
  fast_entries = 0;
  step_count_start = int'(fast_status_seen.step_count);
  release_count_start = int'(fast_status_seen.release_count);
  tristate_events = 0;
  tristate_hot = 0;
  tristate_worst = 0.0;
  foreach (driven_since_rise[k]) driven_since_rise[k] = 1'b0;
endtask

always @(negedge clk) begin
  logic [NumPhases-1:0] high;
  int count;
  int position;
  int gap_limit;
  bit at_old;
  bit at_new;
  real limit;
  real current;

  high = pwm & pwm_oe;

  // Active count as the phase manager reports it, followed in every test so
  // that a change just before the checks start is known to them
  count = observed_active();
  if (rst_n && count != count_now) begin
    count_before = count_now;
    count_now = count;
    count_change_clock = clock_count;
    if (cadence_on) begin
      count_changes++;
      if (count < count_low) count_low = count;
      if (count > count_high) count_high = count;
    end
  end

  if (cadence_on && rst_n && fault !== 1'b1) begin

    if (u_monitor.fast_now && !fast_q) fast_entries++;
    fast_q = u_monitor.fast_now;

    // A fast mode drives or blanks every phase, so the cadence restarts after it
    if (observed_mode() != MODE_LINEAR) begin
      foreach (driven_since_rise[k]) driven_since_rise[k] = 1'b0;
      last_any_rise = 0;
      linear_from = clock_count + 1;
    end

    for (int k = 0; k < NumPhases; k++) begin
      // Rises
      if (high[k] === 1'b1 && high_q[k] !== 1'b1) begin
        cadence_rises++;
        position = rise_position(clock_count);
        at_old = k < count_before && rise_in_slot(position, PhaseOffsetTable[count_before][k]);
        at_new = k < count_now && rise_in_slot(position, PhaseOffsetTable[count_now][k]);
        if (observed_mode() == MODE_LINEAR && !at_old && !at_new)
          cadence_error($sformatf(
                        "phase %0d rose at carrier %0d, off its slot for %0d or %0d phases",
                        k,
                        position,
                        count_before,
                        count_now
                        ));
        if (driven_since_rise[k]) begin
          if (clock_count - last_rise[k] < ClocksPerCycle / 2)
            cadence_error($sformatf(
                          "phase %0d pulsed twice within %0d clocks",
                          k,
                          clock_count - last_rise[k]
                          ));
          else if (clock_count - last_rise[k] >= ClocksPerCycle + ClocksPerCycle / 2)
            cadence_error($sformatf(
                          "phase %0d skipped a pulse (%0d clocks between rises)",
                          k,
                          clock_count - last_rise[k]
                          ));
        end

        // Coverage across all phases
        if (last_any_rise != 0 && observed_mode() == MODE_LINEAR) begin
          if (clock_count - count_change_clock > 2 * ClocksPerCycle)
            gap_limit = spacing_of(count_now) + 1;
          else gap_limit = spacing_of(count_now) + spacing_of(count_before) + 2;
          if (clock_count - last_any_rise > widest_gap) widest_gap = clock_count - last_any_rise;
          if (clock_count - last_any_rise > gap_limit)
            cadence_error($sformatf(
                          "no phase rose for %0d clocks (limit %0d, %0d to %0d phases)",
                          clock_count - last_any_rise,
                          gap_limit,
                          count_before,
                          count_now
                          ));
        end
        last_any_rise = clock_count;
        last_rise[k] = clock_count;
        driven_since_rise[k] = 1'b1;
      end

      // Tri-state edges, judged against the phase current the plant holds
      if (pwm_oe[k] !== 1'b1) driven_since_rise[k] = 1'b0;
      if (drive_q[k] === 1'b1 && pwm_oe[k] !== 1'b1 && seq_status.state == SEQ_ON) begin
        current = u_plant.il[k] < 0.0 ? -u_plant.il[k] : u_plant.il[k];
        limit = tristate_limit(k);
        tristate_events++;
        if (current > tristate_worst) tristate_worst = current;
        if (current > limit) begin
          tristate_hot++;
          if (tristate_hot <= 8)
            fail($sformatf("phase %0d tri-stated carrying %.2f A (limit %.2f A)", k, u_plant.il[k],
                           limit));
        end
      end
    end
  end else begin
    foreach (driven_since_rise[k]) driven_since_rise[k] = 1'b0;
    fast_q = 1'b0;
  end

  // Width of the latest pulse of each phase
  for (int k = 0; k < NumPhases; k++) begin
    if (high[k] === 1'b1 && high_q[k] !== 1'b1) last_width[k] = 0;
    if (high[k] === 1'b1) last_width[k]++;
  end
  high_q  = high;
  drive_q = pwm_oe;
end

// Largest current a phase may carry when it is tri-stated: the zero level
// plus half the ripple of its last pulse, since the sample is taken at mid
// on-time and the tri-state comes at the next cycle start
function automatic real tristate_limit(input int phase);
  real ripple;
  ripple = (u_plant.vin - u_plant.vout) / u_plant.inductance * real'(last_width[phase]) * ClockSeconds;
  return real'(cfg_shadow.phase.zero_level) * PhaseLsb + 0.5 * ripple + 0.5;
endfunction

function automatic int sequencer_step_events();
  return int'(fast_status_seen.step_count) - step_count_start;
endfunction

function automatic int sequencer_release_events();
  return int'(fast_status_seen.release_count) - release_count_start;
endfunction

task automatic report_cadence(input string what);
  /*verilator no_inline_task*/
  note($sformatf(
       "%s: %0d step and %0d release events counted by the sequencer",
       what,
       sequencer_step_events(),
       sequencer_release_events()
       ));
  note($sformatf(
       "%s: %0d rises, %0d count changes (%0d to %0d phases), widest gap %0d clocks, %0d fast-mode entries",
       what,
       cadence_rises,
       count_changes,
       count_low,
       count_high,
       widest_gap,
       fast_entries
       ));
  note($sformatf(
       "%s: %0d tri-state edges in ON, %0d above the limit, largest current %.2f A",
       what,
       tristate_events,
       tristate_hot,
       tristate_worst
       ));
endtask


// Sharing figure of the specification, with the 64-cycle spread reported
// alongside as information
localparam int SettleCycles = 4096;
localparam int ShareCycles = 4096;
localparam int ShareWindow = 64;
localparam real ShareLong = 2.0;

// Per-phase currents at the plant, averaged over windows of whole cycles
real phase_mean[NumPhases];
real share_long_worst;
real share_short_worst;

task automatic measure_sharing(input int phases, input int cycles);
  /*verilator no_inline_task*/
  real sum[NumPhases];
  real window[NumPhases];
  real mean;
  real deviation;
  real window_worst;
  string windows_text;
  int windows;

  windows_text = "";
  foreach (sum[k]) sum[k] = 0.0;
  share_short_worst = 0.0;
  windows = cycles / ShareWindow;
  repeat (windows) begin
    foreach (window[k]) window[k] = 0.0;
    repeat (ShareWindow * ClocksPerCycle) begin
      @(negedge clk);
      for (int k = 0; k < NumPhases; k++) window[k] += u_plant.il[k];
    end
    mean = 0.0;
    for (int k = 0; k < phases; k++) mean += window[k] / phases;
    window_worst = 0.0;
    for (int k = 0; k < phases; k++) begin
      deviation = (window[k] - mean) / (ShareWindow * ClocksPerCycle);
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > window_worst) window_worst = deviation;
    end
    if (window_worst > share_short_worst) share_short_worst = window_worst;
    windows_text = {windows_text, $sformatf(" %.2f", window_worst)};
    foreach (sum[k]) sum[k] += window[k];
  end
  note($sformatf("largest deviation in each window of %0d cycles (A):%s", ShareWindow, windows_text));
  foreach (phase_mean[k]) phase_mean[k] = sum[k] / (windows * ShareWindow * ClocksPerCycle);
  mean = 0.0;
  for (int k = 0; k < phases; k++) mean += phase_mean[k] / phases;
  share_long_worst = 0.0;
  for (int k = 0; k < phases; k++) begin
    deviation = phase_mean[k] - mean;
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > share_long_worst) share_long_worst = deviation;
  end
endtask

// Plus and minus a fraction of the nominal DCR on alternate phases
task automatic set_dcr_mismatch(input real fraction);
  /*verilator no_inline_task*/
  for (int k = 0; k < NumPhases; k++)
    u_plant.dcr[k] = NominalDcr * (1.0 + ((k % 2 == 0) ? fraction : -fraction));
endtask

// Fewest active phases that drops reach
function automatic int phase_floor();
  int floor;
  floor = int'(cfg_shadow.phase.min_active);
  return floor < int'(cfg_shadow.dpwm.populated) ? floor : int'(cfg_shadow.dpwm.populated);
endfunction

// Count the phase manager settles at for a load, from the default levels
function automatic int settled_count(input real load, input int from);
  int n;
  real add_amps;
  real drop_amps;
  n = from;
  add_amps = real'(cfg_shadow.phase.add_level) * PhaseLsb;
  drop_amps = real'(cfg_shadow.phase.drop_level) * PhaseLsb;
  if (!PHASE_MGMT || !cfg_shadow.phase.enable) return int'(cfg_shadow.dpwm.populated);
  while (n < int'(cfg_shadow.dpwm.populated) && load > n * add_amps) n++;
  while (n > phase_floor() && load < (n - 1) * drop_amps) n--;
  return n;
endfunction

// Waits until the count reaches a value, one drop per dwell plus steering
task automatic wait_count(input int n, input longint unsigned limit_clocks, output bit ok);
  /*verilator no_inline_task*/
  longint unsigned start;
  start = clock_count;
  while (observed_active() != n && clock_count - start < limit_clocks) @(negedge clk);
  ok = observed_active() == n;
endtask

function automatic longint unsigned drop_clocks(input int drops);
  return longint'(drops + 1) * (longint'(cfg_shadow.phase.dwell_cycles) +
                                longint'(cfg_shadow.phase.drop_timeout_cycles) + 4) * ClocksPerCycle;
endfunction

// Sense noise, a uniform offset on every sample of every phase
int sense_noise_lsb = 0;
longint unsigned sense_seen[NumPhases];

initial foreach (sense_seen[k]) sense_seen[k] = 0;

always @(posedge clk) begin
  if (sense_noise_lsb > 0)
    for (int k = 0; k < NumPhases; k++)
    if (u_isense.sample_count[k] != sense_seen[k]) begin
      sense_seen[k] = u_isense.sample_count[k];
      u_isense.add_offset(k, int'(random_range(2 * sense_noise_lsb)) - sense_noise_lsb, 1);
    end
end

// Reference moves at the pin
int vref_moves = 0;
logic [VrefW-1:0] vref_q = '0;
bit vref_watch = 1'b0;

always @(posedge clk) begin
  if (vref_watch && vref !== vref_q) begin
    vref_moves++;
    note($sformatf("vref_o %0d to %0d, AVP code %0d, sensed total %0d", vref_q, vref, avp_code(),
                   total_seen));
  end
  vref_q <= vref;
end

// Settings
// Each one is a register field, written read-modify-write over I2C, and the
// shadow that the models use follows it. Tests write them before the rail is
// enabled, where no model state depends on when they land.
task automatic write_setting(input string name, input int value);
  /*verilator no_inline_task*/
  logic [7:0] addr;
  int lsb;
  int width;
  logic [15:0] word;
  logic [15:0] mask;

  case (name)
    "ref_gen.vid": begin
      addr = AddrVid;
      lsb = FieldVidLsb;
      width = FieldVidW;
      cfg_shadow.ref_gen.vid = vref_t'(value);
    end
    "ref_gen.avp_hysteresis": begin
      addr = AddrAvpHysteresis;
      lsb = FieldAvpHysteresisLsb;
      width = FieldAvpHysteresisW;
      cfg_shadow.ref_gen.avp_hysteresis = hysteresis_t'(value);
    end
    "dpwm.populated": begin
      addr = AddrDpwmPopulated;
      lsb = FieldDpwmPopulatedLsb;
      width = FieldDpwmPopulatedW;
      cfg_shadow.dpwm.populated = phase_count_t'(value);
    end
    "balance.enable": begin
      addr = AddrBalConfig;
      lsb = FieldBalConfigEnableLsb;
      width = FieldBalConfigEnableW;
      cfg_shadow.balance.enable = value[0];
    end
    "load_line.enable": begin
      addr = AddrLlConfig;
      lsb = FieldLlConfigEnableLsb;
      width = FieldLlConfigEnableW;
      cfg_shadow.load_line.enable = value[0];
    end
    "load_line.resistance": begin
      addr = AddrLlResistance;
      lsb = FieldLlResistanceLsb;
      width = FieldLlResistanceW;
      cfg_shadow.load_line.resistance = resistance_t'(value);
    end
    "phase.enable": begin
      addr = AddrPhEnable;
      lsb = FieldPhEnableLsb;
      width = FieldPhEnableW;
      cfg_shadow.phase.enable = value[0];
    end
    default: begin
      fail($sformatf("setting %s has no register here", name));
      return;
    end
  endcase
  mask = 16'(((1 << width) - 1) << lsb);
  reg_read(addr, word);
  word = (word & ~mask) | (16'(value << lsb) & mask);
  reg_write(addr, word);
  reg_read(addr, word);
  check((int'(word & mask) >> lsb) == value, $sformatf(
        "setting %s reads back %0d, written %0d", name, int'(word & mask) >> lsb, value));
endtask

// Rail up from OFF at a load, reaching it at 2 A/us once in ON
task automatic rail_up(input real load);
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned ramp_clocks;
  u_plant.set_load(load > 5.0 ? 5.0 : load);
  ramp_clocks = (longint'(cfg_shadow.ref_gen.vid) << 16) / CfgDefault.ref_gen.soft_start_rate;
  set_enable(1'b1);
  wait_pgood(ramp_clocks + 20_000, ok);
  check(ok, "rail did not reach ON");
  if (load > 5.0) begin
    u_plant.set_load(load, 2.0);
    wait_us((load - 5.0) / 2.0);
  end
endtask

// Sharing after the settle time of the specification
// With the DCRs 20 % above and below nominal on alternate phases, the load
// runs until the count has settled and then SettleCycles more, and the
// phase currents are judged over ShareCycles.
task automatic balance_run(input real load, input int phases, input string what);
  /*verilator no_inline_task*/
  bit ok;
  real mismatch;
  longint unsigned settled_clock;

  if (!$value$plusargs("MISMATCH=%f", mismatch)) mismatch = 0.2;
  set_dcr_mismatch(mismatch);
  log_count_changes = 1'b1;
  rail_up(load);
  wait_count(phases, drop_clocks(NumPhases - phases), ok);
  check(ok, $sformatf("%s: %0d phases active at %.0f A, expected %0d", what, observed_active(),
                      load, phases));
  settled_clock = clock_count;
  wait_clocks(longint'(SettleCycles) * ClocksPerCycle);
  check(count_changes_since(settled_clock) == 0, $sformatf("%s: count moved while settling", what));
  measure_sharing(phases, ShareCycles);

  for (int k = 0; k < NumPhases; k++)
    note($sformatf(
         "phase %0d: dcr %.2f mOhm, %.3f A, trim %0d", k, u_plant.dcr[k] * 1e3, phase_mean[k],
         int'(trims_seen[k])));
  note($sformatf(
       "%s: %.0f A on %0d phases, worst deviation from the mean %.3f A over %0d cycles (limit %.1f), %.3f A over %0d",
       what,
       load,
       phases,
       share_long_worst,
       ShareCycles,
       ShareLong,
       share_short_worst,
       ShareWindow
       ));
  check(share_long_worst <= ShareLong, $sformatf(
        "%s: a phase is %.3f A from the mean over %0d cycles", what, share_long_worst, ShareCycles));
  for (int k = phases; k < NumPhases; k++)
    check(phase_mean[k] < 0.05 && phase_mean[k] > -0.05, $sformatf(
          "%s: inactive phase %0d carries %.3f A", what, k, phase_mean[k]));
  report_prediction(what);
  check(mean_checked > 100, $sformatf("%s: only %0d trim means checked", what, mean_checked));
  check(predict_errors == 0, $sformatf("%s: trims, totals or AVP off the model", what));
endtask

// Count changes seen by the observation point since a clock
longint unsigned last_change_clock = 0;
int last_active = -1;
bit log_count_changes = 1'b0;

always @(negedge clk) begin
  if (rst_n && int'(active_seen) != last_active) begin
    if (log_count_changes)
      note($sformatf("active count %0d to %0d, sensed total %0d, load %.1f A, phase currents %s",
                     last_active, active_seen, total_seen, u_plant.load_source, phase_currents()));
    last_active = int'(active_seen);
    last_change_clock = clock_count;
  end
end

function automatic string phase_currents();
  string text;
  text = "";
  for (int k = 0; k < NumPhases; k++) text = {text, $sformatf(" %.1f", u_plant.il[k])};
  return text;
endfunction

function automatic int count_changes_since(input longint unsigned clock);
  return (last_change_clock > clock) ? 1 : 0;
endfunction

task automatic test_balance_share();
  /*verilator no_inline_task*/
  real load;
  if (!$value$plusargs("LOAD=%f", load)) load = 30.0;
  begin_test(12_000_000);
  balance_run(load, settled_count(load, NumPhases), $sformatf("sharing at %.0f A", load));
endtask

// Long runs at 3, 5, 6 and 7 phases, reached through the phase manager's
// own drops from eight
task automatic test_balance_long_run();
  /*verilator no_inline_task*/
  int phases;
  real load;
  if (!$value$plusargs("PHASES=%d", phases)) phases = 3;
  load = real'(cfg_shadow.phase.drop_level) * PhaseLsb * (phases - 1) + 6.0;
  begin_test(16_000_000);
  check(settled_count(load, NumPhases) == phases, "load does not settle at the wanted count");
  balance_run(load, phases, $sformatf("long run at %0d phases", phases));
endtask

// Target 2 with the load line on, at 1 mOhm
// The setpoint minus the load line is the VID voltage less 1 mOhm times the
// load current, averaged over the same 1,000 cycles as the output.
localparam int LoadLineCode = 64;

// Filter time constants to wait before a steady-state figure. The filter
// output is within a quarter code of a move of D codes after ln(4 D) time
// constants, and 8 covers D up to the 511-code limit.
localparam int LineSettleConstants = 8;
localparam real LoadLineOhms = 1e-3;

task automatic test_load_line();
  /*verilator no_inline_task*/
  real load;
  int vid;
  int phases;
  real v_sum;
  real i_sum;
  real dac_sum;
  real line;
  real error_lsb;
  real dac_lsb;
  real vref_sum;
  real avp_sum;
  real sensed_sum;
  longint unsigned sensed_count;
  real sensed_codes;
  real true_codes;
  int vref_low;
  int vref_high;
  int avp_low;
  int avp_high;
  longint unsigned count;
  bit ok;

  if (!$value$plusargs("LOAD=%f", load)) load = 5.0;
  if (!$value$plusargs("VID=%d", vid)) vid = 960;
  begin_test(12_000_000);
  write_setting("ref_gen.vid", vid);
  write_setting("load_line.resistance", LoadLineCode);
  write_setting("load_line.enable", 1);
  rail_up(load);
  phases = settled_count(load, NumPhases);
  wait_count(phases, drop_clocks(NumPhases - phases), ok);
  check(ok, $sformatf("%0d phases active at %.0f A, expected %0d", observed_active(), load, phases));

  // Steady state: the balance settle time after the last count change, and
  // the load-line filter settled after the load arrived
  while (clock_count < last_change_clock + longint'(SettleCycles) * ClocksPerCycle) @(negedge clk);
  wait_clocks(longint'(LineSettleConstants << cfg_shadow.load_line.filter_shift) * ClocksPerCycle);

  v_sum = 0.0;
  sensed_sum = 0.0;
  sensed_count = 0;
  avp_sum = 0.0;
  i_sum = 0.0;
  dac_sum = 0.0;
  vref_sum = 0.0;
  vref_low = int'(vref);
  vref_high = int'(vref);
  avp_low = avp_code();
  avp_high = avp_code();
  count = 0;
  repeat (1000 * ClocksPerCycle) begin
    @(negedge clk);
    v_sum += u_plant.vout;
    i_sum += u_plant.i_load;
    dac_sum += u_plant.vout - setpoint();
    vref_sum += real'(vref);
    avp_sum += real'(avp_code());
    if (total_valid_seen === 1'b1) begin
      sensed_sum += real'(total_seen) * PhaseLsb;
      sensed_count++;
    end
    if (int'(vref) < vref_low) vref_low = int'(vref);
    if (int'(vref) > vref_high) vref_high = int'(vref);
    if (avp_code() < avp_low) avp_low = avp_code();
    if (avp_code() > avp_high) avp_high = avp_code();
    count++;
  end

  line = LoadLineOhms * i_sum / count;
  error_lsb = (v_sum / count - (real'(vid) * AdcLsb - line)) / AdcLsb;
  dac_lsb = dac_sum / count / AdcLsb;
  note($sformatf(
       "VID %0d, %.1f A on %0d phases: load line %.3f mV, AVP code %0d, vref_o %0d",
       vid,
       i_sum / count,
       observed_active(),
       line * 1e3,
       avp_code(),
       vref
       ));
  note($sformatf(
       "over the window: vref_o %0d to %0d (average %.3f), AVP code %0d to %0d",
       vref_low,
       vref_high,
       vref_sum / count,
       avp_low,
       avp_high
       ));
  note($sformatf(
       "average vout - (setpoint - load line) %.3f LSB, vout - DAC %.3f LSB over 1000 cycles",
       error_lsb,
       dac_lsb
       ));

  // Where the error comes from, in LSB: the loop (output against the DAC),
  // the applied offset against the AVP code (hysteresis), the AVP code
  // against the sensed total times R, and the sensed total against the load
  true_codes = line / AdcLsb;
  sensed_codes = LoadLineOhms * sensed_sum / sensed_count / AdcLsb;
  note($sformatf(
       "error %.3f = loop %.3f + code minus applied %.3f + R x sensed minus code %.3f + R x (load - sensed) %.3f",
       error_lsb,
       dac_lsb,
       avp_sum / count - (real'(vid) - vref_sum / count),
       sensed_codes - avp_sum / count,
       true_codes - sensed_codes
       ));
  note($sformatf("sensed total %.3f A against the load %.3f A", sensed_sum / sensed_count,
                 i_sum / count));
  write_result("load_line", error_lsb, dac_lsb);
  report_prediction("load line");
  check(avp_errors == 0 && predict_errors == 0, "AVP code or trims off the model");
  check(error_lsb >= -1.0 && error_lsb <= 1.0, $sformatf(
        "average output %.3f LSB from setpoint minus load line", error_lsb));
endtask

task automatic write_result(input string name, input real error_lsb, input real dac_lsb);
  /*verilator no_inline_task*/
  int file;
  file = $fopen({out_dir, "/", name, ".txt"}, "w");
  if (file != 0) begin
    $fdisplay(file, "error_lsb %.4f", error_lsb);
    $fdisplay(file, "dac_error_lsb %.4f", dac_lsb);
    $fclose(file);
  end
endtask

// AVP under sense noise at constant load: the reference stays put
localparam int SenseNoiseLsb = 4;

task automatic test_avp_noise();
  /*verilator no_inline_task*/
  real load;
  int start_vref;
  real total_sum;
  longint unsigned total_count;
  real mean_offset;
  if (!$value$plusargs("LOAD=%f", load)) load = 60.0;
  begin_test(6_000_000);
  write_setting("load_line.resistance", LoadLineCode);
  write_setting("load_line.enable", 1);
  rail_up(load);
  sense_noise_lsb = SenseNoiseLsb;
  wait_clocks(longint'(LineSettleConstants << cfg_shadow.load_line.filter_shift) * ClocksPerCycle);
  start_vref = int'(vref);
  vref_moves = 0;
  vref_watch = 1'b1;
  total_sum = 0.0;
  total_count = 0;
  repeat (longint'(2000 * ClocksPerUs)) begin
    @(negedge clk);
    if (total_valid_seen === 1'b1) begin
      total_sum += real'(total_seen);
      total_count++;
    end
  end
  vref_watch = 1'b0;

  // Exact offset S R / 320 codes of the mean total, before the floors of v
  mean_offset = total_count == 0 ? 0.0 : total_sum / total_count * real'(LoadLineCode) / 320.0;
  note($sformatf("mean sensed total %.3f codes over %0d strobes, exact offset %.3f codes",
                 total_count == 0 ? 0.0 : total_sum / total_count, total_count, mean_offset));
  note($sformatf(
       "%.4f A, sense noise +-%0d LSB: vref_o %0d (VID %0d, AVP %0d), %0d moves over 2 ms",
       load,
       SenseNoiseLsb,
       vref,
       cfg_shadow.ref_gen.vid,
       avp_code(),
       vref_moves
       ));
  report_prediction("AVP under noise");
  check(start_vref < int'(cfg_shadow.ref_gen.vid), "no load line applied");
  check(total_count > 0, "no total strobe over the watch");
  check(vref_moves == 0, $sformatf("vref_o moved %0d times at constant load", vref_moves));
  check(predict_errors == 0, "AVP code off the model");
endtask

// Load sweep from 2 A to 120 A and back, through every add and drop
// After each load change the test waits for the count the levels give and
// then holds the load a while longer, with the cadence checks on throughout.
task automatic load_sweep(input bit expect_fixed);
  /*verilator no_inline_task*/
  real loads[] = '{2.0, 10.0, 20.0, 35.0, 50.0, 65.0, 80.0, 100.0, 120.0,
                   100.0, 80.0, 65.0, 50.0, 35.0, 20.0, 10.0, 2.0};
  int populated;
  int expected;
  int largest;
  int smallest;
  bit ok;

  populated = int'(cfg_shadow.dpwm.populated);
  begin_test(40_000_000);
  rail_up(2.0);
  expected = settled_count(2.0, populated);
  wait_count(expected, drop_clocks(populated), ok);
  check(ok, $sformatf("%0d phases active at 2 A, expected %0d", observed_active(), expected));
  cadence_reset();
  cadence_on = 1'b1;
  largest = observed_active();
  smallest = observed_active();
  foreach (loads[i]) begin
    u_plant.set_load(loads[i], 2.0);
    wait_us(60);
    expected = settled_count(loads[i], observed_active());
    wait_count(expected, drop_clocks(populated), ok);
    check(ok, $sformatf("%0d phases active at %.0f A, expected %0d", observed_active(), loads[i],
                        expected));
    wait_us(200);
    if (expect_fixed)
      check(pwm_oe === '1, $sformatf("phases tri-stated in ON (oe %b) without phase management",
                                     pwm_oe));
    note($sformatf(
         "%.0f A: %0d phases active, %0d driven, widest gap so far %0d clocks",
         loads[i],
         observed_active(),
         $countones(pwm_oe),
         widest_gap
         ));
  end
  cadence_on = 1'b0;
  report_cadence("load sweep");
  report_prediction("load sweep");

  check(fast_entries == 0, $sformatf("%0d fast-mode entries at the pins during the sweep",
                                     fast_entries));
  check(sequencer_step_events() == 0 && sequencer_release_events() == 0, $sformatf(
        "%0d step and %0d release events during the sweep",
        sequencer_step_events(),
        sequencer_release_events()
        ));
  check(cadence_errors == 0, "pulse cadence broken at a count change");
  check(tristate_hot == 0, $sformatf("%0d phases tri-stated while carrying current", tristate_hot));
  check(predict_errors == 0, "trims, totals, AVP or count off the model");
  if (expect_fixed) begin
    check(count_changes == 0 && count_low == populated, $sformatf(
          "active count moved (%0d changes, lowest %0d)", count_changes, count_low));
  end else begin
    check(count_low == phase_floor() && count_high == populated, $sformatf(
          "sweep covered %0d to %0d phases, expected %0d to %0d", count_low, count_high,
          phase_floor(), populated));
    check(count_changes >= 2 * (populated - phase_floor()), $sformatf(
          "only %0d count changes", count_changes));
  end
endtask

// A load release that meets a phase drop
// The load is lowered until a drop starts, and a 40 A release at 400 A/us
// comes while the leaving phase is still being steered. RELEASE must blank
// the driven phases first and keep the leaving phase driven through it, and
// the drop, cleared by the freeze, may finish only after the fast mode and
// its lockout, with the phase near zero current when it is tri-stated.
localparam real ReleaseAmps = 40.0;

task automatic test_release_at_drop();
  /*verilator no_inline_task*/
  int count_before_drop;
  int leaving;
  real load;
  longint unsigned release_clock;
  longint unsigned quiet_clock;
  longint unsigned drop_clock;
  bit released;
  bit blanked;
  bit tristated_early;
  bit ok;

  begin_test(12_000_000);
  rail_up(100.0);
  wait_us(100);
  cadence_reset();
  cadence_on = 1'b1;

  // Lower the load just under the drop level of eight phases
  load = real'(cfg_shadow.phase.drop_level) * PhaseLsb * (NumPhases - 1) - 4.0;
  u_plant.set_load(load, 2.0);
  while (!observed_dropping() && clock_count < cycle_limit - 4_000_000) @(negedge clk);
  check(observed_dropping(), "no drop started");
  count_before_drop = observed_active();
  leaving = count_before_drop - 1;
  note($sformatf("drop of phase %0d started at %.1f A", leaving, u_plant.i_load));

  u_plant.set_load(load - ReleaseAmps, 400.0);
  release_clock = 0;
  quiet_clock = 0;
  drop_clock = 0;
  released = 1'b0;
  blanked = 1'b0;
  tristated_early = 1'b0;
  while (clock_count < cycle_limit - 100_000 && (drop_clock == 0 || clock_count < drop_clock + 4 * ClocksPerCycle)) begin
    @(negedge clk);
    if (observed_mode() == MODE_RELEASE) begin
      if (!released) release_clock = clock_count;
      released = 1'b1;
      if ((pwm & pwm_oe) == '0) blanked = 1'b1;
      if (pwm_oe[leaving] !== 1'b1) tristated_early = 1'b1;
    end
    if (released && quiet_clock == 0 && !observed_frozen()) quiet_clock = clock_count;
    if (drop_clock == 0 && observed_active() < count_before_drop) drop_clock = clock_count;
    if (!released && clock_count > cycle_limit / 2) break;
  end
  cadence_on = 1'b0;
  report_cadence("release at a drop");
  note($sformatf(
       "RELEASE at %0d, fast mode and lockout over at %0d, count %0d to %0d at %0d",
       release_clock,
       quiet_clock,
       count_before_drop,
       observed_active(),
       drop_clock
       ));

  check(released, "no RELEASE after the load release");
  check(blanked, "RELEASE did not blank the driven phases");
  check(!tristated_early, $sformatf("phase %0d tri-stated during RELEASE", leaving));
  check(drop_clock != 0, "the drop never completed");
  check(drop_clock == 0 || quiet_clock == 0 || drop_clock > quiet_clock, $sformatf(
        "count fell at clock %0d, before the fast mode and lockout ended at %0d",
        drop_clock,
        quiet_clock
        ));
  check(tristate_hot == 0, "a phase was tri-stated while carrying current");
  check(fault === 1'b0, "fault after the release");
endtask

task automatic run_balance_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  predict_on = 1'b1;
  case (name)
    "balance_share": test_balance_share();
    "balance_long_run": test_balance_long_run();
    "load_line": test_load_line();
    "load_sweep": load_sweep(!PHASE_MGMT);
    "avp_noise": test_avp_noise();
    "release_at_drop": test_release_at_drop();
    default: begin
      found = 1'b0;
      predict_on = 1'b0;
    end
  endcase
endtask
