// VID rise tests of tb_top: the active count through slews and AVP moves

localparam int VidRiseLow = 1280;
localparam int VidRiseHigh = 1600;
localparam real VidRiseLoad = 5.0;
localparam int VidRiseDwell = 24;
localparam int VidRiseTimeout = 16;
localparam real VidRiseTrackLimit = 40e-3;
localparam int AvpResistance = 128;
localparam int AvpFilterShift = 5;
localparam real AvpLowLoad = 2.0;
localparam real AvpHighLoad = 7.0;
localparam int AvpSettleConstants = 8;
localparam int AvpMoveMin = 12;

function automatic int carrier_at(input longint unsigned clock);
  return int'((clock - logic_start_clock) % ClocksPerCycle);
endfunction

// Master cycle start number n (from 1) at or after a clock
function automatic longint unsigned cycle_start_from(input longint unsigned clock, input int n);
  longint unsigned first;
  first = clock + longint'((ClocksPerCycle - carrier_at(clock)) % ClocksPerCycle);
  return first + longint'(n - 1) * ClocksPerCycle;
endfunction

function automatic longint unsigned ref_steps(input int codes);
  int rate;
  rate = CfgDefault.ref_gen.slew_rate;
  return (longint'(codes) * 65536 + rate - 1) / rate;
endfunction

// Add rule judge, from the observation points
// A rise of N decided in clock c must come from STEP (within the last few
// clocks) or from rule 6 at a cycle start, with the latest total of clock c
// (strobes before c) and N = min(P, max(N + 1, M)).
localparam int AddJudgeStepClocks = 3;

bit add_judge_on = 1'b0;
int add_judge_errors = 0;
int add_judge_adds = 0;
int judge_count_q = 0;
bit judge_cycle_q = 1'b0;
int judge_total_q = 0;
int judge_latest = 0;
int judge_step_age = AddJudgeStepClocks + 1;

// Predicted total of the add rule, formed from the sense pins
localparam int AddJudgeWindow = 6;
int predict_code[NumPhases] = '{default: 0};
int predict_rise[NumPhases] = '{default: 0};
int predict_history[AddJudgeWindow] = '{default: 0};

function automatic int rule_add_count(input int count, input int total);
  int m;
  int populated;
  populated = int'(u_monitor.populated);
  m = NumPhases;
  for (int j = NumPhases; j >= 1; j--)
    if (total <= j * int'(CfgDefault.phase.add_level)) m = j;
  return m > count + 1 ? (m < populated ? m : populated) :
                         (count + 1 < populated ? count + 1 : populated);
endfunction

// Latest code and rise of every active phase, and the predicted total
// L + 2 max(E, 0) of the add rule, with E the rises less 8 codes each
function automatic int predicted_total(input int count);
  int latest;
  int rise;
  latest = 0;
  rise = 0;
  for (int k = 0; k < NumPhases; k++) begin
    if (k >= count) begin
      predict_code[k] = 0;
      predict_rise[k] = 0;
    end else if (isense_valid[k] === 1'b1) begin
      predict_rise[k] = int'(isense_data[k]) - predict_code[k];
      predict_code[k] = int'(isense_data[k]);
    end
    if (k < count) begin
      latest += predict_code[k];
      rise += predict_rise[k] - 8;
    end
  end
  return latest + 2 * (rise > 0 ? rise : 0);
endfunction

always @(negedge clk) begin
  int now;
  int floor_count;
  bit asked;
  now = observed_active();
  if (add_judge_on && now > judge_count_q) begin
    add_judge_adds++;
    floor_count = int'(CfgDefault.phase.min_active);
    asked = judge_cycle_q && judge_count_q < floor_count &&
        now == rule_add_count(judge_count_q, judge_total_q);
    foreach (predict_history[age])
      if (predict_history[age] > judge_count_q * int'(CfgDefault.phase.add_level) &&
          now == rule_add_count(judge_count_q, predict_history[age]))
        asked = 1'b1;
    if (!asked && judge_step_age > AddJudgeStepClocks && add_judge_errors++ == 0)
      fail($sformatf("active count rose from %0d to %0d with the latest total %0d codes%s",
                     judge_count_q, now, judge_total_q,
                     $sformatf(" and the predicted total %0d", predict_history[0])));
  end
  for (int age = AddJudgeWindow - 1; age > 0; age--) predict_history[age] = predict_history[age - 1];
  predict_history[0] = predicted_total(now);
  judge_count_q = now;
  judge_cycle_q = carrier_at(clock_count) == 0;
  judge_total_q = judge_latest;
  if (total_valid_seen === 1'b1) judge_latest = int'(total_seen);
  if (observed_mode() == MODE_STEP) judge_step_age = 0;
  else if (judge_step_age <= AddJudgeStepClocks) judge_step_age++;
end

// Short dwell and drop time-out, kept for the whole test
task automatic shed_to_one(input string what);
  /*verilator no_inline_task*/
  bit ok;
  reg_write(AddrPhDropTimeout, 16'(VidRiseTimeout));
  set_phase_dwell(VidRiseDwell);
  wait_active_count(1, 3000, ok);
  check(ok, $sformatf("%s: rail did not shed to one phase (%0d active)", what,
                      observed_active()));
  wait_us(20);
  check(pwm_oe === NumPhases'(1), $sformatf("%s: one phase active but drive enables %b", what,
                                            pwm_oe));
endtask

// VID write, returning once the register file has taken it
// The request leaves the I2C target in the clock in which SCL starts the one
// stretch of the write, and the setting holds from two clocks later. The
// transfer itself finishes in the background.
task automatic start_vid_write(input int code, output longint unsigned applied);
  /*verilator no_inline_task*/
  fork
    reg_write(AddrVid, 16'(code));
  join_none
  do @(negedge clk); while (scl_oe !== 1'b1);
  applied = clock_count + 2;
endtask

// Reference timing at the pins for a slew of `codes` from a setting of clock t
// r takes its first step in clock t + 3 and vref_o lags r by two clocks.
task automatic check_slew_clocks(input longint unsigned applied, input int codes,
                                 input longint unsigned first_move, input longint unsigned arrival,
                                 input string what);
  /*verilator no_inline_task*/
  longint unsigned expected_first;
  longint unsigned expected_arrival;
  expected_first = applied + 4 + ref_steps(1);
  expected_arrival = applied + 4 + ref_steps(codes);
  note($sformatf("%s: vref_o first moved at t + %0d and arrived at t + %0d (expected %0d and %0d)",
                 what, first_move - applied, arrival - applied, expected_first - applied,
                 expected_arrival - applied));
  check(first_move == expected_first, $sformatf("%s: vref_o first moved at t + %0d, expected t + %0d",
                                               what, first_move - applied,
                                               expected_first - applied));
  check(arrival == expected_arrival, $sformatf("%s: vref_o arrived at t + %0d, expected t + %0d",
                                              what, arrival - applied,
                                              expected_arrival - applied));
endtask

// VID rise from one active phase of eight
// With the write's setting in clock t, vid_rise_o is high from t + 3 and N = 8
// from t + 4. A tri-stated phase follows the offset of the present count, so
// phase k starts at its first cycle start whose sampling point (o_k - 4) comes
// in t + 4 or later, and its pin rises one clock after it, by t + 520. The
// rise ends with r at the goal in clock E - 1, and the dwell restarts in
// every clock before E. A drop can start at the dwell-th cycle start from E
// and remove a phase one cycle start later at the earliest, so N stays 8
// through that cycle start, and the first drop lands by the time-out after it.
task automatic test_vid_rise_shed();
  /*verilator no_inline_task*/
  bit ok;
  real mean;
  real above;
  real below;
  real diff;
  longint unsigned applied;
  longint unsigned count_clock;
  longint unsigned sample_clock;
  int sample_point;
  longint unsigned rise_end;
  longint unsigned hold_until;
  longint unsigned drop_deadline;
  longint unsigned shed_deadline;
  longint unsigned first_move;
  longint unsigned arrival;
  longint unsigned first_drop;
  longint unsigned expected_start[NumPhases];
  longint unsigned seen_start[NumPhases];
  longint unsigned steps_before;
  longint unsigned releases_before;
  int gaps;
  int count_errors;
  int early;
  int expected_count;
  string starts;

  begin_test(SoftStartClocks + 4000 * ClocksPerUs);
  u_plant.set_load(VidRiseLoad);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  shed_to_one("before the rise");
  settle_output(200, "at one phase", mean);

  steps_before = step_entries;
  releases_before = release_entries;
  above = 0.0;
  below = 0.0;
  start_vid_write(VidRiseHigh, applied);
  count_clock = applied + 4;
  seen_start[0] = 0;
  expected_start[0] = 0;
  for (int k = 1; k < NumPhases; k++) begin
    sample_point = (int'(PhaseOffsetTable[NumPhases][k]) + ClocksPerCycle - 4) % ClocksPerCycle;
    sample_clock = count_clock;
    while (carrier_at(sample_clock) != sample_point) sample_clock++;
    seen_start[k] = 0;
    expected_start[k] = sample_clock + 5;
  end
  rise_end = applied + 3 + ref_steps(VidRiseHigh - VidRiseLow);
  hold_until = cycle_start_from(rise_end, VidRiseDwell + 1);
  drop_deadline = cycle_start_from(rise_end, VidRiseDwell + VidRiseTimeout) + 1;

  // Rise, then the dwell at eight phases
  gaps = 0;
  early = 0;
  count_errors = 0;
  first_move = 0;
  arrival = 0;
  do begin
    if (pwm_oe[0] !== 1'b1 && gaps++ == 0)
      fail($sformatf("phase 0 not driven at t + %0d", clock_count - applied));
    for (int k = 1; k < NumPhases; k++) begin
      if (seen_start[k] == 0 && pwm_oe[k] === 1'b1) begin
        seen_start[k] = clock_count;
        if (clock_count < count_clock && early++ == 0)
          fail($sformatf("phase %0d driven at t + %0d, before the rise", k,
                         clock_count - applied));
      end else if (seen_start[k] != 0 && pwm_oe[k] !== 1'b1 && gaps++ == 0) begin
        fail($sformatf("phase %0d tri-stated at t + %0d, during the rise or the dwell after it",
                       k, clock_count - applied));
      end
    end
    expected_count = clock_count < count_clock ? 1 : NumPhases;
    if (observed_active() != expected_count && count_errors++ == 0)
      fail($sformatf("active count %0d at t + %0d, expected %0d", observed_active(),
                     clock_count - applied, expected_count));
    if (first_move == 0 && int'(vref) == VidRiseLow + 1) first_move = clock_count;
    if (arrival == 0 && int'(vref) == VidRiseHigh) arrival = clock_count;
    diff = u_plant.vout - setpoint();
    if (diff > above) above = diff;
    if (-diff > below) below = -diff;
    @(negedge clk);
  end while (clock_count <= hold_until);

  check_slew_clocks(applied, VidRiseHigh - VidRiseLow, first_move, arrival, "rise");
  starts = "";
  for (int k = 1; k < NumPhases; k++)
    starts = {starts, $sformatf(" %0d:%0d/%0d", k,
                                seen_start[k] == 0 ? -1 : longint'(seen_start[k] - applied),
                                expected_start[k] - applied)};
  note($sformatf("phase starts at t + (seen/expected):%s", starts));
  for (int k = 1; k < NumPhases; k++)
    check(seen_start[k] == expected_start[k], $sformatf(
          "phase %0d first driven at t + %0d, expected t + %0d", k,
          seen_start[k] == 0 ? -1 : longint'(seen_start[k] - applied),
          expected_start[k] - applied));
  note($sformatf("from the write to the end of the dwell vout went %.2f mV above and %.2f mV below vref_o",
                 above * 1e3, below * 1e3));
  check(above <= VidRiseTrackLimit && below <= VidRiseTrackLimit, $sformatf(
        "vout off the reference by +%.2f / -%.2f mV during the rise (limit %.0f mV)", above * 1e3,
        below * 1e3, VidRiseTrackLimit * 1e3));
  check(step_entries == steps_before && release_entries == releases_before, $sformatf(
        "%0d STEP and %0d RELEASE entries during the rise", step_entries - steps_before,
        release_entries - releases_before));

  // Drops resume after the dwell
  first_drop = 0;
  while (first_drop == 0 && clock_count <= drop_deadline + ClocksPerCycle) begin
    if (observed_active() < NumPhases) first_drop = clock_count;
    @(negedge clk);
  end
  note($sformatf("first drop at t + %0d, dwell ends at t + %0d, latest allowed t + %0d",
                 first_drop == 0 ? -1 : longint'(first_drop - applied), hold_until - applied,
                 drop_deadline - applied));
  check(first_drop != 0 && first_drop <= drop_deadline, $sformatf(
        "no drop within the time-out after the dwell (active count %0d)", observed_active()));
  // At two phases the drop to one waits for the filtered total to read under
  // drop_level, which a phase sinking current can hold off, so we ask for the
  // drops down to two
  shed_deadline = clock_count + 8 * longint'(VidRiseDwell + VidRiseTimeout + 2) * ClocksPerCycle;
  while (observed_active() > 2 && clock_count < shed_deadline) begin
    if (pwm_oe[0] !== 1'b1 && gaps++ == 0) fail("phase 0 not driven while dropping back");
    @(negedge clk);
  end
  check(observed_active() <= 2, $sformatf("drops stopped at %0d active phases",
                                          observed_active()));
  wait_clocks(4 * ClocksPerCycle);
  note($sformatf("%0d active after the drops, drive enables %b", observed_active(), pwm_oe));
  settle_output(200, "at 1.0 V after the drops", mean);
  track_output(20 * ClocksPerUs, 10e-3, "after the drops at 1.0 V");
endtask

// VID slew down at one active phase
// The count holds through the slew. In the dwell after it the recovery from
// the slew can lift the total, so there an add must be one the add rule asks
// for.
task automatic test_vid_fall_shed();
  /*verilator no_inline_task*/
  bit ok;
  real mean;
  real high;
  real low;
  real diff;
  longint unsigned applied;
  longint unsigned watch_end;
  longint unsigned first_move;
  longint unsigned arrival;
  longint unsigned expected_first;
  longint unsigned expected_arrival;
  int oe_errors;
  int count_errors;

  begin_test(SoftStartClocks + 4000 * ClocksPerUs);
  u_plant.set_load(VidRiseLoad);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  reg_write(AddrPhDropTimeout, 16'(VidRiseTimeout));
  set_phase_dwell(VidRiseDwell);
  move_vid(VidRiseHigh);
  shed_to_one("at 1.0 V");
  settle_output(200, "at one phase", mean);

  // Going down, code r0 - k shows once r is below r0 - k + 1
  start_vid_write(VidRiseLow, applied);
  expected_first = applied + 5;
  expected_arrival = applied + 5 +
      longint'(VidRiseHigh - VidRiseLow - 1) * 65536 / CfgDefault.ref_gen.slew_rate;
  watch_end = expected_arrival + longint'(VidRiseDwell + 2) * ClocksPerCycle;
  high = 0.0;
  low = 0.0;
  oe_errors = 0;
  count_errors = 0;
  first_move = 0;
  arrival = 0;
  add_judge_on = 1'b1;
  do begin
    if (clock_count <= expected_arrival) begin
      if (pwm_oe !== NumPhases'(1) && oe_errors++ == 0)
        fail($sformatf("drive enables %b at t + %0d, expected phase 0 alone", pwm_oe,
                       clock_count - applied));
      if (observed_active() != 1 && count_errors++ == 0)
        fail($sformatf("active count %0d at t + %0d during the slew down", observed_active(),
                       clock_count - applied));
    end else if (pwm_oe[0] !== 1'b1 && oe_errors++ == 0) begin
      fail($sformatf("phase 0 not driven at t + %0d", clock_count - applied));
    end
    if (first_move == 0 && int'(vref) == VidRiseHigh - 1) first_move = clock_count;
    if (arrival == 0 && int'(vref) == VidRiseLow) arrival = clock_count;
    diff = u_plant.vout - setpoint();
    if (diff > high) high = diff;
    if (diff < low) low = diff;
    @(negedge clk);
  end while (clock_count <= watch_end);
  add_judge_on = 1'b0;

  note($sformatf("fall: vref_o first moved at t + %0d and arrived at t + %0d (expected %0d and %0d)",
                 first_move - applied, arrival - applied, expected_first - applied,
                 expected_arrival - applied));
  check(first_move == expected_first, $sformatf("fall: vref_o first moved at t + %0d, expected t + %0d",
                                                first_move - applied, expected_first - applied));
  check(arrival == expected_arrival, $sformatf("fall: vref_o arrived at t + %0d, expected t + %0d",
                                               arrival - applied, expected_arrival - applied));
  note($sformatf("vout - vref from %.2f to %.2f mV during the fall and the dwell", low * 1e3,
                 high * 1e3));
  check(high < OvLevel * AdcLsb && -low < UvLevel * AdcLsb, $sformatf(
        "vout - vref reached %.2f to %.2f mV, beyond the OV or UV level", low * 1e3, high * 1e3));
  note($sformatf("%0d adds after the fall, each asked for by the add rule, %0d active now",
                 add_judge_adds, observed_active()));
  settle_output(200, "at 0.8 V after the fall", mean);
  track_output(20 * ClocksPerUs, 10e-3, "at 0.8 V after the fall");
endtask

// AVP moves at one active phase
// At 2 mOhm the load change from 2 to 7 A and back moves the offset by about
// 16 codes each way, so the reference falls and then rises without a VID
// write. The latest total stays under add_level, so the add rule asks for
// no phase at any time and N must stay 1.
task automatic avp_move(input real load, input string what);
  /*verilator no_inline_task*/
  int oe_errors;
  int count_errors;
  int vref_low;
  int vref_high;
  int vref_start;
  int avp_start;
  int total;
  int total_max;
  longint unsigned watch_end;

  vref_start = int'(vref);
  vref_low = vref_start;
  vref_high = vref_start;
  avp_start = avp_code();
  oe_errors = 0;
  count_errors = 0;
  total_max = 0;
  add_judge_on = 1'b1;
  u_plant.set_load(load, 2.0);
  watch_end = clock_count +
      longint'(AvpSettleConstants << AvpFilterShift) * ClocksPerCycle;
  while (clock_count < watch_end) begin
    @(negedge clk);
    if (pwm_oe !== NumPhases'(1) && oe_errors++ == 0)
      fail($sformatf("%s: drive enables %b at vref_o %0d, expected phase 0 alone", what, pwm_oe,
                     vref));
    if (observed_active() != 1 && count_errors++ == 0)
      fail($sformatf("%s: active count %0d at vref_o %0d", what, observed_active(), vref));
    total = 0;
    foreach (shadow_code[k]) total += shadow_code[k];
    if (total > total_max) total_max = total;
    if (int'(vref) < vref_low) vref_low = int'(vref);
    if (int'(vref) > vref_high) vref_high = int'(vref);
  end
  add_judge_on = 1'b0;
  note($sformatf("%s: vref_o %0d to %0d (from %0d, now %0d), AVP offset %0d to %0d, largest pin total %0d codes",
                 what, vref_low, vref_high, vref_start, int'(vref), avp_start, avp_code(), total_max));
  check(total_max <= int'(CfgDefault.phase.add_level), $sformatf(
        "%s: pin total reached %0d codes, so the case no longer rules out an add", what,
        total_max));
endtask

task automatic test_avp_move_shed();
  /*verilator no_inline_task*/
  bit ok;
  real mean;
  int vref_before;
  logic [15:0] value;

  begin_test(SoftStartClocks + 3000 * ClocksPerUs);
  u_plant.set_load(AvpLowLoad);
  reg_write(AddrLlResistance, 16'(AvpResistance));
  reg_read(AddrLlConfig, value);
  value[FieldLlConfigFilterShiftLsb+:FieldLlConfigFilterShiftW] = AvpFilterShift;
  value[FieldLlConfigEnableLsb] = 1'b1;
  reg_write(AddrLlConfig, value);
  start_rail(ok);
  check(ok, "rail did not reach ON");
  shed_to_one("at 2 A with the load line");
  wait_clocks(longint'(AvpSettleConstants << AvpFilterShift) * ClocksPerCycle);

  vref_before = int'(vref);
  avp_move(AvpHighLoad, "load up, reference down");
  check(vref_before - int'(vref) >= AvpMoveMin, $sformatf(
        "reference fell by %0d codes at the load rise, expected %0d or more", vref_before - int'(vref),
        AvpMoveMin));
  vref_before = int'(vref);
  avp_move(AvpLowLoad, "load down, reference up");
  check(int'(vref) - vref_before >= AvpMoveMin, $sformatf(
        "reference rose by %0d codes at the load fall, expected %0d or more", int'(vref) - vref_before,
        AvpMoveMin));
  settle_output(200, "after the AVP moves", mean);
endtask

task automatic run_vid_rise_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "vid_rise_shed": test_vid_rise_shed();
    "vid_fall_shed": test_vid_fall_shed();
    "avp_move_shed": test_avp_move_shed();
    default: found = 1'b0;
  endcase
endtask
