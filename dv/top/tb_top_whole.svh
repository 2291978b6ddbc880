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
  u_scoreboard.comp.set_coef(!bank, COEF_KP, value);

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
  u_scoreboard.comp.set_coef(1'b1, COEF_KP, 16'h1900);
  u_scoreboard.comp.set_coef(1'b1, COEF_KD, 16'h0680);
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

// Random load, VID and register traffic with every check running
// Settings are drawn from the parts of their legal ranges that keep the
// rail inside its OV, UV and OC levels, because a fault would end the
// traffic long before the run is over.
localparam int RandomEvents = 40;

function automatic int random_between(input int low, input int high);
  return low + int'(random_range(high - low));
endfunction

task automatic random_setting();
  logic [7:0] addr;
  int value;
  case (random_range(7))
    0: begin
      addr  = AddrDetStepLevel;
      value = random_between(14, 24);
    end
    1: begin
      addr  = AddrDetReleaseLevel;
      value = random_between(18, 30);
    end
    2: begin
      addr  = AddrDetWindow;
      value = 'h024 | (random_between(0, 2) << 8);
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
    default: begin
      addr  = AddrAvpHysteresis;
      value = random_between(1, 3);
    end
  endcase
  expect_written(int'(addr), value);
endtask

// New Kp and Kd in the inactive bank, then a swap
task automatic random_bank_change();
  bit bank;
  int kp;
  int kd;
  int unsigned changes;
  bank = active_bank;
  kp = int'(PidCoefDefault.kp) + random_between(-512, 512);
  kd = int'(PidCoefDefault.kd) + random_between(-384, 384);
  expect_written(int'(coef_addr(!bank, COEF_KP)), kp);
  expect_written(int'(coef_addr(!bank, COEF_KD)), kd);
  u_scoreboard.comp.set_coef(!bank, COEF_KP, 16'(kp));
  u_scoreboard.comp.set_coef(!bank, COEF_KD, 16'(kd));
  changes = bank_changes;
  reg_write(AddrBankSwap, 16'h0001);
  wait_clocks(ClocksPerCycle + 8);
  check(bank_changes == changes + 1, "random swap not taken within a switching cycle");
endtask

task automatic test_random_whole();
  bit ok;
  int events;
  int kind;
  real load;
  real target;
  real slew;
  int steps;
  int vids;
  int settings;
  int swaps;
  longint unsigned fast_before;

  if (!$value$plusargs("EVENTS=%d", events)) events = RandomEvents;
  define_register_map();
  reset_shadow();
  begin_test(SoftStartClocks + longint'(events) * 120 * ClocksPerUs);
  load = 5.0;
  u_plant.set_load(load);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  wait_us(20);

  steps = 0;
  vids = 0;
  settings = 0;
  swaps = 0;
  fast_before = step_entries + release_entries;
  for (int index = 0; index < events; index++) begin
    kind = int'(random_range(9));
    if (kind < 5) begin
      target = 2.0 + real'(random_range(1080)) * 0.1;
      slew = kind < 3 ? 400.0 : 1.0 + real'(random_range(399));
      u_plant.step_load(target, slew);
      load = target;
      steps++;
    end else if (kind < 7) begin
      move_vid(random_between(MinSlewVid, MaxSlewVid), 1'b0);
      vids++;
    end else if (kind < 9) begin
      random_setting();
      settings++;
    end else begin
      random_bank_change();
      swaps++;
    end
    wait_us(10.0 + real'(random_range(70)));
  end

  note($sformatf("%0d load changes, %0d VID moves, %0d settings, %0d swaps, %0d fast-mode entries",
                 steps, vids, settings, swaps, step_entries + release_entries - fast_before));
  note($sformatf("%0d exit and %0d swap preloads judged, %0d clocks with fault_o high",
                 u_invariants.exits_checked, u_invariants.swaps_checked,
                 u_invariants.fault_clocks));
  check(step_entries + release_entries > fast_before, "no fast mode in the whole run");
  check(u_invariants.exits_checked > 0, "no exit preload judged");
  u_plant.set_load(StepBase, 2.0);
  wait_us(60);
endtask

task automatic run_whole_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "bank_write_in_fast_mode": test_bank_write_in_fast_mode();
    "swap_at_exit": test_swap_at_exit();
    "random_whole": test_random_whole();
    default: found = 1'b0;
  endcase
endtask
