// Whole-block tests of tb_top: coefficient banks in fast mode and random traffic

localparam int LandTries = 8;
localparam int SwapCarrier = 1;
localparam int JudgeAfterStretch = 3;
localparam int LandAim = 8;
localparam int FirstLatencyGuess = 80;
localparam real StepBase = 5.0;
localparam real StepTop = 45.0;

// Invariant verdict
int unsigned invariant_errors_seen = 0;

always @(negedge clk) begin
  if (u_invariants.error_count != invariant_errors_seen) begin
    if (invariant_errors_seen == 0) fail($sformatf("invariant: %s", u_invariants.first_error));
    invariant_errors_seen = u_invariants.error_count;
  end
end

// Active bank at the compensator input, with the clock of its last change
logic active_bank;
logic active_bank_q = 1'b0;
longint unsigned bank_change_clock = 0;
int unsigned bank_changes = 0;

assign active_bank = u_dut.u_compensator.active_bank_i;

always @(negedge clk) begin
  if (!rst_n) begin
    active_bank_q = 1'b0;
  end else begin
    if (active_bank !== active_bank_q) begin
      bank_changes++;
      bank_change_clock = clock_count;
    end
    active_bank_q = active_bank;
  end
end

function automatic int carrier_of(input longint unsigned clock);
  return int'((clock - logic_start_clock) % ClocksPerCycle);
endfunction

function automatic logic [7:0] coef_addr(input bit bank, input coef_sel_e sel);
  return AddrCoef0Kp + 8'(4 * int'(bank)) + 8'(int'(sel) - int'(COEF_KP));
endfunction

// Register write timed against a load change
// The write reaches the register file at the stretch after its last data
// bit, a fixed time after the SCL rise one bit earlier. We fire the load
// change from that rise, which leaves time to fire before the request, and
// look at the mode in the clock the write is judged.
localparam int AnchorRise = 34;
localparam int StepAllowance = 30;

typedef struct {
  bit ack;
  longint unsigned anchor_clock;
  longint unsigned stretch_clock;
  longint unsigned fire_clock;
  longint unsigned entry_clock;
  fast_mode_e judged_mode;
} timed_write_t;

typedef enum int {
  FIRE_NONE,
  FIRE_LAND,
  FIRE_SCAN
} fire_plan_e;

int stretch_after_anchor = -1;
int land_latency = FirstLatencyGuess;

// First clock after a request in clock c in which the bank shows a swap
function automatic longint unsigned swap_clock_after(input longint unsigned c);
  return c + longint'((ClocksPerCycle + SwapCarrier - 1 - carrier_of(c)) % ClocksPerCycle) + 1;
endfunction

task automatic timed_write(input logic [7:0] addr, input logic [15:0] value,
                           input real load_after, input fire_plan_e plan, input int scan_offset,
                           output timed_write_t result);
  /*verilator no_inline_task*/
  longint unsigned request;
  longint signed delay;
  bit ack;

  result.ack = 1'b0;
  result.anchor_clock = 0;
  result.stretch_clock = 0;
  result.fire_clock = 0;
  result.entry_clock = 0;
  result.judged_mode = MODE_LINEAR;
  fork
    begin
      reg_write_ack(addr, value, ack);
    end
    begin
      repeat (AnchorRise) @(posedge scl);
      result.anchor_clock = clock_count;
      if (plan != FIRE_NONE && stretch_after_anchor > 0) begin
        request = result.anchor_clock + stretch_after_anchor + JudgeAfterStretch;
        if (plan == FIRE_LAND) delay = longint'(request) - land_latency - LandAim;
        else delay = longint'(swap_clock_after(request)) + scan_offset - land_latency - StepAllowance;
        delay -= longint'(result.anchor_clock);
        if (delay > 0) wait_clocks(delay);
        result.fire_clock = clock_count;
        u_plant.step_load(load_after, StepSlew);
        while (fast_mode == MODE_LINEAR && clock_count < result.fire_clock + 400) @(negedge clk);
        result.entry_clock = clock_count;
      end
    end
    begin
      @(posedge scl_oe);
      result.stretch_clock = clock_count;
      wait_clocks(JudgeAfterStretch);
      @(negedge clk);
      result.judged_mode = fast_mode;
    end
  join
  result.ack = ack;
  if (stretch_after_anchor < 0) stretch_after_anchor = int'(result.stretch_clock - result.anchor_clock);
  if (plan != FIRE_NONE && result.entry_clock > result.fire_clock &&
      result.entry_clock < result.fire_clock + 400)
    land_latency = int'(result.entry_clock - result.fire_clock);
endtask

// Bring the load to where the next event starts and let the rail settle
task automatic prepare_event(input fast_mode_e want);
  /*verilator no_inline_task*/
  real mean;
  u_plant.set_load(want == MODE_STEP ? StepBase : StepTop, 2.0);
  wait_us(25);
  settle_output(300, "before the event", mean);
  wait_us(5);
endtask

// Write with its judge clock inside the wanted fast mode, retried until it lands
task automatic write_in_mode(input fast_mode_e want, input logic [7:0] addr,
                             input logic [15:0] value, output timed_write_t result,
                             output bit landed);
  /*verilator no_inline_task*/
  landed = 1'b0;
  for (int attempt = 0; attempt < LandTries && !landed; attempt++) begin
    prepare_event(want);
    timed_write(addr, value, want == MODE_STEP ? StepTop : StepBase, FIRE_LAND, 0, result);
    landed = result.judged_mode == want;
    note($sformatf("write 0x%04h to 0x%02h, try %0d: judged in %s, %0d clocks after entry",
                   value, addr, attempt, result.judged_mode.name(),
                   longint'(result.stretch_clock + JudgeAfterStretch) - longint'(result.entry_clock)));
    if (addr == AddrBankSwap) check_swap_taken(result);
  end
  check(landed, $sformatf("write to 0x%02h never judged in %s", addr, want.name()));
endtask

// A swap is taken at the first cycle start after its request
task automatic check_swap_taken(input timed_write_t result);
  /*verilator no_inline_task*/
  int unsigned changes;
  longint unsigned request_clock;
  changes = bank_changes;
  request_clock = result.stretch_clock + JudgeAfterStretch;
  if (clock_count + 8 < request_clock + ClocksPerCycle) wait_clocks(ClocksPerCycle + 8);
  if (bank_change_clock < result.stretch_clock) begin
    fail("swap request not taken within one switching cycle");
  end else begin
    check(carrier_of(bank_change_clock) == SwapCarrier, $sformatf(
          "bank changed at carrier %0d, not in the clock after a cycle start",
          carrier_of(bank_change_clock)));
    check(bank_change_clock - request_clock <= ClocksPerCycle + 2, $sformatf(
          "bank changed %0d clocks after the request", bank_change_clock - request_clock));
  end
endtask

// Coefficient writes and a swap, each judged inside one fast mode
int unsigned kp_offset = 0;

task automatic bank_writes_in_mode(input fast_mode_e want);
  /*verilator no_inline_task*/
  timed_write_t result;
  bit landed;
  bit bank;
  int changes;
  longint unsigned exits;
  logic [15:0] value;
  logic [15:0] read_back;
  logic [7:0] addr;

  // Inactive bank takes the write
  bank = active_bank;
  addr = coef_addr(!bank, COEF_KP);
  kp_offset += 'h100;
  value = 16'(int'(PidCoefDefault.kp) + kp_offset);
  write_in_mode(want, addr, value, result, landed);
  check(result.ack, $sformatf("%s: inactive bank write refused", want.name()));
  reg_read(addr, read_back);
  check(read_back == value, $sformatf("%s: inactive Kp reads 0x%04h, wrote 0x%04h", want.name(),
                                      read_back, value));
  reg_shadow[addr] = value;

  // Active bank refuses it
  addr = coef_addr(bank, COEF_KP);
  write_in_mode(want, addr, 16'h1234, result, landed);
  check(!result.ack, $sformatf("%s: active bank write acknowledged", want.name()));
  reg_read(addr, read_back);
  check(read_back == reg_shadow[addr][15:0], $sformatf(
        "%s: active Kp reads 0x%04h after a refused write, expected 0x%04h", want.name(),
        read_back, reg_shadow[addr]));

  // Swap, retried attempts each toggle the bank
  exits = u_invariants.exits_checked;
  changes = bank_changes;
  write_in_mode(want, AddrBankSwap, 16'h0001, result, landed);
  check(bank_changes != changes, $sformatf("%s: swap never taken", want.name()));
  wait_us(5);
  check(u_invariants.exits_checked > exits, $sformatf("%s: no exit preload judged", want.name()));
endtask

task automatic test_bank_write_in_fast_mode();
  /*verilator no_inline_task*/
  bit ok;
  timed_write_t result;

  define_register_map();
  reset_shadow();
  begin_test(SoftStartClocks + 4000 * ClocksPerUs);
  u_plant.set_load(StepBase);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  // Stretch timing from a plain write
  timed_write(AddrVid, 16'(BootVid), 0.0, FIRE_NONE, 0, result);
  check(result.ack, "VID write refused");
  note($sformatf("write judged %0d clocks after the anchor rise",
                 stretch_after_anchor + JudgeAfterStretch));

  bank_writes_in_mode(MODE_STEP);
  bank_writes_in_mode(MODE_RELEASE);
  note($sformatf("%0d exit and %0d swap preloads judged, %0d fast-mode exits",
                 u_invariants.exits_checked, u_invariants.swaps_checked, u_invariants.mode_exits));
  u_plant.set_load(StepBase, 2.0);
  wait_us(40);
endtask

// Entry clock of the latest exit update
longint unsigned exit_entry_clock = 0;
longint unsigned update_entry_clock = 0;
bit exit_watch_held = 1'b0;
bit exit_watch_hold_seen = 1'b0;

always @(negedge clk) begin
  if (!rst_n) begin
    exit_watch_held = 1'b0;
    exit_watch_hold_seen = 1'b0;
  end else begin
    if (u_dut.u_compensator.hold_i === 1'b1) exit_watch_hold_seen = 1'b1;
    if (u_dut.u_compensator.x_valid_i === 1'b1) begin
      update_entry_clock = clock_count;
      if (u_dut.u_compensator.run_i === 1'b1 && u_dut.u_compensator.hold_i === 1'b0 &&
          (exit_watch_held || exit_watch_hold_seen))
        exit_entry_clock = clock_count;
      exit_watch_held = u_dut.u_compensator.run_i === 1'b1 &&
                        u_dut.u_compensator.hold_i === 1'b1;
      exit_watch_hold_seen = 1'b0;
    end
  end
end

// Carrier position of the next update entry, modulo one update period
localparam int UpdateClocks = 4 * SampleSpacing;

task automatic update_phase(output int phase);
  /*verilator no_inline_task*/
  longint unsigned seen;
  seen = update_entry_clock;
  while (update_entry_clock == seen) @(negedge clk);
  phase = carrier_of(update_entry_clock) % UpdateClocks;
endtask

// Put update entries on the swap clock of every cycle start, so that a swap
// can land exactly on the exit update. A later ADC phase delays the entries
// within a sample, and short stalls move the group of four by whole samples.
// The phase moves without a reset, because a reset would move the carrier
// against the ADC by the length of the reset.
task automatic align_updates_to_swaps();
  /*verilator no_inline_task*/
  int phase;
  int shift;
  longint unsigned last_strobe;

  wait_clocks(8 * UpdateClocks);
  update_phase(phase);
  shift = (UpdateClocks + SwapCarrier - phase) % SampleSpacing;
  if (shift != 0) begin
    u_adc.strobe_phase = (u_adc.strobe_phase + shift) % SampleSpacing;
    wait_clocks(8 * UpdateClocks);
    update_phase(phase);
  end
  shift = ((UpdateClocks + SwapCarrier - phase) % UpdateClocks) / SampleSpacing;
  while (shift > 0) begin
    stall_adc(shift > 2 ? 2 : shift, last_strobe);
    shift -= shift > 2 ? 2 : shift;
  end
  wait_clocks(2 * UpdateClocks);
  update_phase(phase);
  check(phase == SwapCarrier % UpdateClocks, $sformatf(
        "update entries at carrier %0d modulo %0d after alignment, wanted %0d", phase,
        UpdateClocks, SwapCarrier % UpdateClocks));
endtask

// Swap requests scanned across the exit update
localparam int ScanFirst = -160;
localparam int ScanLast = 160;
localparam int ScanStep = 32;

task automatic test_swap_at_exit();
  /*verilator no_inline_task*/
  bit ok;
  timed_write_t result;
  int offset;
  int swaps_early;
  int swaps_on;
  int swaps_late;
  longint signed lead;
  longint unsigned exits;
  longint unsigned exit_before;

  define_register_map();
  reset_shadow();
  begin_test(SoftStartClocks + 6000 * ClocksPerUs);
  align_updates_to_swaps();
  u_plant.set_load(StepBase);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  // Bank 1 gets a quarter more proportional gain and half the derivative
  expect_written(coef_addr(1'b1, COEF_KP), 'h1900);
  expect_written(coef_addr(1'b1, COEF_KD), 'h0680);
  timed_write(AddrVid, 16'(BootVid), 0.0, FIRE_NONE, 0, result);

  swaps_early = 0;
  swaps_on = 0;
  swaps_late = 0;
  exits = u_invariants.exits_checked;
  for (offset = ScanFirst; offset <= ScanLast; offset += ScanStep) begin
    prepare_event(MODE_STEP);
    exit_before = exit_entry_clock;
    timed_write(AddrBankSwap, 16'h0001, StepTop, FIRE_SCAN, offset, result);
    check(result.ack, "swap request refused");
    wait_clocks(ClocksPerCycle + 8);
    check_swap_taken(result);
    if (exit_entry_clock == exit_before) begin
      fail($sformatf("no exit update after the step at offset %0d", offset));
      continue;
    end
    lead = longint'(exit_entry_clock) - longint'(bank_change_clock);
    if (lead > 0) swaps_early++;
    else if (lead == 0) swaps_on++;
    else swaps_late++;
    note($sformatf("offset %0d: bank shows the swap %0d clocks before the exit update entry",
                   offset, lead));
  end
  note($sformatf("swaps before, on and after the exit update: %0d %0d %0d", swaps_early,
                 swaps_on, swaps_late));
  check(swaps_early > 0 && swaps_on > 0 && swaps_late > 0, "the scan missed a placement of the swap");
  check(u_invariants.exits_checked > exits, "no exit preload judged");
  u_plant.set_load(StepBase, 2.0);
  wait_us(40);
endtask

// Random traffic over the whole block
// Load steps, VID moves, settings, bank swaps and phase-count changes come at
// random, and every run also gets an overload, a long ADC stall, a reset pin
// pulse and an enable toggle at random points. Every fault is judged against
// the plant and cleared over I2C once its cause has gone.
localparam longint unsigned WholeRunClocks = 3_000_000;
localparam real PhaseBudget = 13.0;
localparam real LoadCeiling = 110.0;
localparam real LoadFloor = 2.0;
localparam int ClearTries = 8;
localparam real ClearRetryUs = 20.0;
localparam longint unsigned RailLimit =
    (longint'(MaxSlewVid) << 16) / CfgDefault.ref_gen.soft_start_rate + 20_000;

typedef enum int {
  PLAN_OVERLOAD,
  PLAN_STALL,
  PLAN_RESET,
  PLAN_ENABLE
} whole_plan_e;

localparam int PlanCount = 4;

real whole_load = 0.0;
int whole_populated = NumPhases;
int unsigned whole_clears_granted = 0;
int unsigned whole_clears_refused = 0;
int unsigned whole_unplanned = 0;
int unsigned whole_fallbacks = 0;

function automatic int random_between(input int low, input int high);
  return low + int'(random_range(high - low));
endfunction

// Steady load that the populated phases carry well inside their OC level
function automatic real load_limit();
  real limit;
  limit = PhaseBudget * real'(whole_populated);
  return limit < LoadCeiling ? limit : LoadCeiling;
endfunction

function automatic real random_load();
  return LoadFloor + real'(random_range(int'((load_limit() - LoadFloor) * 10.0))) * 0.1;
endfunction

// A reset returns every register, so the testbench forgets what it wrote
task automatic forget_settings();
  /*verilator no_inline_task*/
  reset_shadow();
  whole_populated = NumPhases;
  u_monitor.populated = NumPhases;
endtask

task automatic random_setting();
  /*verilator no_inline_task*/
  logic [7:0] addr;
  int value;
  int window;
  case (random_range(14))
    0: begin
      addr  = AddrDetStepLevel;
      value = random_between(14, 24);
    end
    1: begin
      addr  = AddrDetReleaseLevel;
      value = random_between(18, 30);
    end
    2: begin
      // Mostly the default M and D, sometimes a change that restarts the fill
      addr = AddrDetWindow;
      case (random_range(3))
        0: window = 'h023;
        1: window = 'h034;
        default: window = 'h024;
      endcase
      value = window | (random_between(0, 2) << 8);
    end
    3: begin
      addr  = AddrDetStepExit;
      value = random_between(4, 8);
    end
    4: begin
      addr  = AddrFastLockout;
      value = random_between(96, 384);
    end
    5: begin
      addr  = AddrFastGain;
      value = random_between(16, 26) | (random_between(10, 18) << 8);
    end
    6: begin
      addr  = AddrSlewRate;
      value = random_between(2731, 5461);
    end
    7: begin
      addr  = AddrAvpHysteresis;
      value = random_between(1, 3);
    end
    8: begin
      addr  = AddrFastEnable;
      value = random_range(3) != 0;
    end
    9: begin
      addr  = AddrBalConfig;
      value = int'(random_range(3) != 0) | (random_between(8, 12) << 4);
    end
    10: begin
      addr  = AddrLlConfig;
      value = int'(random_range(1)) | (random_between(5, 7) << 4);
    end
    // u_max keeps room for the recovery of a full step
    11: begin
      addr  = AddrCompUMin;
      value = random_between(0, 120);
    end
    12: begin
      addr  = AddrCompUMax;
      value = random_between(1400, 2047);
    end
    13: begin
      addr  = AddrCompKff;
      value = random_between(24000, 32000);
    end
    default: begin
      addr  = AddrTelemConfig;
      value = random_between(0, 8);
    end
  endcase
  expect_written(int'(addr), value);
endtask

// Phase-management settings, with the drop level kept below the add level
// after every single write
task automatic random_phase_setting();
  /*verilator no_inline_task*/
  int add_level;
  int drop_level;
  case (random_range(3))
    0: expect_written(int'(AddrPhEnable), int'(random_range(3) != 0));
    1: begin
      add_level  = random_between(80, 128);
      drop_level = random_between(40, add_level - 24);
      if (add_level > reg_shadow[AddrPhAddLevel]) begin
        expect_written(int'(AddrPhAddLevel), add_level);
        expect_written(int'(AddrPhDropLevel), drop_level);
      end else begin
        expect_written(int'(AddrPhDropLevel), drop_level);
        expect_written(int'(AddrPhAddLevel), add_level);
      end
    end
    2: expect_written(int'(AddrPhDwell), random_between(16, 750));
    default: begin
      expect_written(int'(AddrPhDropTimeout), random_between(16, 255));
      expect_written(int'(AddrPhZeroLevel), random_between(4, 16));
    end
  endcase
endtask

// New populated count. One populated phase is left out, because the default
// compensator oscillates with a single phase.
task automatic random_populated();
  /*verilator no_inline_task*/
  int phases;
  real limit;
  phases = random_between(2, NumPhases);
  limit  = PhaseBudget * real'(phases);
  if (whole_load > limit) begin
    whole_load = limit * 0.75;
    u_plant.set_load(whole_load, 20.0);
    wait_us(20);
  end
  expect_written(int'(AddrDpwmPopulated), phases);
  whole_populated = phases;
  u_monitor.populated = phases;
endtask

// New coefficients in the inactive bank, then a swap. Kf moves in one
// change of two.
task automatic random_bank_change();
  /*verilator no_inline_task*/
  bit bank;
  int kp;
  int ki;
  int kd;
  int kf;
  int unsigned changes;
  bank = active_bank;
  kp = int'(PidCoefDefault.kp) + random_between(-512, 512);
  ki = int'(PidCoefDefault.ki) + random_between(-256, 256);
  kd = int'(PidCoefDefault.kd) + random_between(-384, 384);
  kf = int'(PidCoefDefault.kf) + random_between(-4000, 4000);
  expect_written(int'(coef_addr(!bank, COEF_KP)), kp);
  expect_written(int'(coef_addr(!bank, COEF_KI)), ki);
  expect_written(int'(coef_addr(!bank, COEF_KD)), kd);
  if (random_range(1) != 0) expect_written(int'(coef_addr(!bank, COEF_KF)), kf);
  changes = bank_changes;
  reg_write(AddrBankSwap, 16'h0001);
  wait_clocks(ClocksPerCycle + 8);
  check(bank_changes == changes + 1, "random swap not taken within a switching cycle");
endtask

// FAULT_CLEAR over I2C, acknowledged exactly when the clear is granted
task automatic clear_over_i2c(input bit expect_grant, input string what);
  /*verilator no_inline_task*/
  bit ack;
  logic [15:0] status;
  reg_write_ack(AddrFaultClear, 16'h0001, ack);
  if (ack) whole_clears_granted++;
  else whole_clears_refused++;
  check(ack == expect_grant, $sformatf("%s: fault clear %s", what, ack ? "granted" : "refused"));
  reg_read(AddrFaultStatus, status);
  if (ack)
    check(fault === 1'b0 && status == '0, $sformatf(
          "%s: fault_o %b and FAULT_STATUS 0x%04h after a granted clear", what, fault, status));
  else
    check(fault === 1'b1 && status[15] && status[4:0] != '0, $sformatf(
          "%s: fault_o %b and FAULT_STATUS 0x%04h after a refused clear", what, fault, status));
endtask

// A u_min above 0 gives minimum pulses from the first update of a soft
// start, which hold the output near 0.19 V while the reference is still
// below 0.09 V and latch OV. Every restart therefore goes back to u_min 0.
task automatic lower_u_min();
  /*verilator no_inline_task*/
  if (reg_shadow[AddrCompUMin] != 0) expect_written(int'(AddrCompUMin), 0);
endtask

// Overload beyond the overcurrent levels, then a clear once the phases are off
task automatic whole_overload();
  /*verilator no_inline_task*/
  bit ok;
  int unsigned rises;
  real target;

  rises  = fault_rises;
  target = 185.0 + real'(random_range(20));
  note($sformatf("overload to %.0f A from %.1f A at %0d populated phases", target, whole_load,
                 whole_populated));
  overcurrent_expected = 1'b1;
  u_plant.set_load(target, OverloadSlew);
  wait_fault(400 * ClocksPerUs, ok);
  @(negedge clk);
  overcurrent_expected = 1'b0;
  check(ok, "no fault with the load beyond the overcurrent levels");
  if (ok) begin
    // With few populated phases the output can collapse before the current
    // samples have counted out their debounce, so UV may come first
    check(fault_rise_first.oc_total || fault_rise_first.oc_phase || fault_rise_first.uv,
          $sformatf("overload gave first cause %b", fault_rise_first));
    check(fault_rises == rises + 1, "the overload fault did not rise exactly once");
    wait_all_tristate(TonMin + 8, ok);
    check(ok, "phases still driven after an overcurrent fault");
  end

  // The overload stays until the inductors are empty, because dropping it
  // earlier would pump their current into the output and latch OV as well
  wait_us(20);
  whole_load = random_load();
  u_plant.set_load(whole_load);
  lower_u_min();
  if (fault === 1'b1) clear_over_i2c(1'b1, "overcurrent with the phases off");
endtask

// ADC silent beyond the lost time: a clear is refused while it stays silent
// and granted after its next strobe
task automatic whole_adc_stall();
  /*verilator no_inline_task*/
  bit ok;
  int unsigned rises;
  longint unsigned last_strobe;

  rises = fault_rises;
  note("ADC stall until a fault clear has been refused");
  wait_accepted_strobe(last_strobe);
  u_adc.strobes_stopped = 1'b1;
  wait_fault(AdcLostClocks + 16, ok);
  @(negedge clk);
  check(ok && fault_rise_first.adc_lost, $sformatf(
        "ADC stall gave fault %b, first cause %b", ok, fault_rise_first));
  check(fault_rises == rises + 1, "the ADC-lost fault did not rise exactly once");
  if (ok) clear_over_i2c(1'b0, "ADC still silent");
  u_adc.strobes_stopped = 1'b0;
  wait_accepted_strobe(last_strobe);
  wait_clocks(4);
  lower_u_min();
  if (ok) clear_over_i2c(1'b1, "ADC back");
endtask

// Reset pin at a random point of the switching cycle, with en still high
task automatic whole_reset_pin();
  /*verilator no_inline_task*/
  bit ok;
  wait_clocks(random_range(ClocksPerCycle - 1));
  random_resets++;
  note($sformatf("reset in %s at vout %.3f V, load %.1f A", seq_status.state.name(),
                 u_plant.vout, u_plant.load_source));
  send_stale_codes();
  assert_reset();
  forget_settings();
  wait_clocks(1 + random_range(40));
  release_reset();
  wait_rail_or_fault(RailLimit, ok);
  check(ok, "rail did not come back after a reset");
endtask

task automatic whole_enable_toggle();
  /*verilator no_inline_task*/
  bit ok;
  longint unsigned low_clocks;
  low_clocks = 5 * ClocksPerUs + random_range(100 * ClocksPerUs);
  note($sformatf("en low for %0d clocks at vout %.3f V", low_clocks, u_plant.vout));
  set_enable(1'b0);
  wait_clocks(low_clocks);
  lower_u_min();
  if (fault !== 1'b1) send_stale_codes();
  set_enable(1'b1);
  wait_rail_or_fault(RailLimit, ok);
  check(ok, "rail did not come back after en rose");
endtask

// A fault the plan did not ask for. It has already been judged against the
// plant, so we lighten the load and clear it over I2C, with the enable pin as
// the last resort.
task automatic whole_recover();
  /*verilator no_inline_task*/
  bit ack;
  bit ok;
  longint unsigned start;

  whole_unplanned++;
  if (whole_load > 0.5 * load_limit()) begin
    whole_load = LoadFloor + 0.5 * (random_load() - LoadFloor);
    u_plant.set_load(whole_load);
  end
  wait_clocks(TonMin + 8);
  lower_u_min();
  ack = 1'b0;
  for (int attempt = 0; attempt < ClearTries && !ack; attempt++) begin
    reg_write_ack(AddrFaultClear, 16'h0001, ack);
    if (ack) whole_clears_granted++;
    else begin
      whole_clears_refused++;
      wait_us(ClearRetryUs);
    end
  end
  if (!ack) begin
    whole_fallbacks++;
    set_enable(1'b0);
    start = clock_count;
    while (fault === 1'b1 && clock_count - start < 300 * ClocksPerUs) @(negedge clk);
    check(fault === 1'b0, "fault not cleared 300 us after en fell");
    set_enable(1'b1);
  end
  wait_rail_or_fault(RailLimit, ok);
endtask

task automatic test_random_whole();
  /*verilator no_inline_task*/
  bit ok;
  int kind;
  int plan_next;
  longint unsigned run_clocks;
  longint unsigned hold;
  longint unsigned plan_clock[PlanCount];
  whole_plan_e plan_kind[PlanCount];
  whole_plan_e swap_kind;
  int pick;
  int steps;
  int vids;
  int settings;
  int swaps;
  int counts;
  int stalls;
  int spacing;
  real slew;

  if (!$value$plusargs("CLOCKS=%d", run_clocks)) run_clocks = WholeRunClocks;
  begin_test(run_clocks + 3 * RailLimit + 600 * ClocksPerUs);
  fault_judged = 1'b1;

  // Random plant state before the rail starts
  u_plant.set_output(real'(random_range(700)) * 1e-3);
  for (int k = 0; k < NumPhases; k++)
    u_plant.set_phase_current(k, real'(int'(random_range(160)) - 80) * 0.1);
  for (int k = 0; k < NumPhases; k++) u_plant.dcr[k] = (0.4 + 0.01 * random_range(20)) * 1e-3;
  u_adc.strobe_phase = random_range(SampleSpacing - 1);
  whole_load = LoadFloor + real'(random_range(380)) * 0.1;
  u_plant.set_load(whole_load);

  // Planned events in a random order, spread over the run
  for (int i = 0; i < PlanCount; i++) plan_kind[i] = whole_plan_e'(i);
  for (int i = PlanCount - 1; i > 0; i--) begin
    pick = int'(random_range(i));
    swap_kind = plan_kind[i];
    plan_kind[i] = plan_kind[pick];
    plan_kind[pick] = swap_kind;
  end
  for (int i = 0; i < PlanCount; i++)
    plan_clock[i] = run_clocks * longint'(i + 1) / longint'(PlanCount + 1);
  note($sformatf("start: vout %.3f V, load %.1f A, ADC strobe phase %0d, plan %s %s %s %s",
                 u_plant.vc, whole_load, u_adc.strobe_phase, plan_kind[0].name(),
                 plan_kind[1].name(), plan_kind[2].name(), plan_kind[3].name()));

  set_enable(1'b1);
  wait_rail_or_fault(RailLimit, ok);
  check(ok, "rail did not start");

  steps = 0;
  vids = 0;
  settings = 0;
  swaps = 0;
  counts = 0;
  stalls = 0;
  spacing = 0;
  plan_next = 0;
  while (clock_count < run_clocks) begin
    if (fault === 1'b1) begin
      whole_recover();
      continue;
    end
    if (pgood !== 1'b1) begin
      wait_rail_or_fault(RailLimit, ok);
      check(ok, $sformatf("rail neither in ON nor faulted, state %s", seq_status.state.name()));
      if (!ok) break;
      continue;
    end

    if (plan_next < PlanCount && clock_count >= plan_clock[plan_next]) begin
      case (plan_kind[plan_next])
        PLAN_OVERLOAD: whole_overload();
        PLAN_STALL: whole_adc_stall();
        PLAN_RESET: whole_reset_pin();
        default: whole_enable_toggle();
      endcase
      plan_next++;
      continue;
    end

    kind = int'(random_range(19));
    if (kind < 8) begin
      // Step or release, mostly at the full test slew
      slew = random_range(2) == 0 ? 1.0 + real'(random_range(399)) : StepSlew;
      whole_load = random_load();
      u_plant.step_load(whole_load, slew);
      steps++;
    end else if (kind < 10) begin
      move_vid(random_between(MinSlewVid, MaxSlewVid), 1'b0);
      vids++;
    end else if (kind < 13) begin
      random_setting();
      settings++;
    end else if (kind < 14) begin
      random_phase_setting();
      settings++;
    end else if (kind < 15) begin
      random_bank_change();
      swaps++;
    end else if (kind < 17) begin
      random_populated();
      counts++;
    end else if (kind < 18) begin
      random_stall();
      stalls++;
    end else begin
      random_spacing_errors();
      spacing++;
    end

    hold = 10 * ClocksPerUs + random_range(70 * ClocksPerUs);
    repeat (hold) begin
      @(negedge clk);
      if (fault === 1'b1) break;
    end
  end

  // Quiet end
  if (fault === 1'b1) whole_recover();
  u_plant.set_load(StepBase, 2.0);
  wait_us(60);

  note($sformatf(
       "%0d load changes, %0d VID moves, %0d settings, %0d swaps, %0d populated counts, %0d short stalls, %0d spacing bursts",
       steps, vids, settings, swaps, counts, stalls, spacing));
  note($sformatf("%0d planned events, %0d resets, %0d faults judged, %0d unplanned, %0d en fallbacks",
                 plan_next, random_resets, faults_judged, whole_unplanned, whole_fallbacks));
  note($sformatf("fault clears over I2C: %0d granted, %0d refused; %0d clocks with fault_o high",
                 whole_clears_granted, whole_clears_refused, u_invariants.fault_clocks));
  note($sformatf("%0d STEP and %0d RELEASE entries, %0d fast-mode exits", step_entries,
                 release_entries, u_invariants.mode_exits));
  note($sformatf("%0d exit and %0d swap preloads judged, %0d exempt, worst hand-back step %0d LSB",
                 u_invariants.exits_checked, u_invariants.swaps_checked,
                 u_invariants.exits_exempt, u_invariants.largest_step));
  check(plan_next == PlanCount, "the run ended before its planned events");
  check(step_entries + release_entries > 0, "no fast mode in the whole run");
  check(u_invariants.exits_checked > 0, "no exit preload judged");
  check(strobes_dropped == random_injected && u_scoreboard.dropped_total == random_injected,
        "not every injected strobe broke the spacing");
endtask

task automatic run_whole_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "bank_write_in_fast_mode": test_bank_write_in_fast_mode();
    "swap_at_exit": test_swap_at_exit();
    "random_whole": test_random_whole();
    default: found = 1'b0;
  endcase
endtask
