// Unit testbench of the reference generator
`timescale 1ps / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_ref_gen;
  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b1;
  localparam int unsigned HalfPeriod = 1302;
  localparam longint unsigned CycleLimit = 700_000;
  localparam int FracBits = 16;
  localparam longint One = longint'(1) << FracBits;
  localparam int VidLow = 960;
  localparam int VidHigh = 1920;

  logic clk = 1'b0;
  logic rst_pin_n = 1'b0;
  logic dut_rst_n;

  ref_cfg_t cfg;
  ref_cmd_e cmd = REF_ZERO;
  avp_t avp = '0;
  vref_t vref;
  ref_status_t status;
  logic vid_rise;

  longint unsigned cycle = 0;
  int checked_cycles = 0;
  int rise_clocks = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bvr_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_pin_n),
      .rst_no(dut_rst_n)
  );

  bvr_ref_gen u_dut (
      .clk_i       (clk),
      .rst_ni      (dut_rst_n),
      .cfg_i       (cfg),
      .cmd_i       (cmd),
      .avp_offset_i(avp),
      .vref_o      (vref),
      .status_o    (status),
      .vid_rise_o  (vid_rise)
  );

  `include "bvr_tb_report.svh"

  // Clocks of a ramp over distance at rate, both in 1/65536 LSB
  function automatic longint ramp_clocks(input longint distance, input longint rate);
    return (distance + rate - 1) / rate;
  endfunction

  // Inputs change at the falling edge, one clock per call
  task automatic step(input int unsigned clocks = 1);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic set_vid(input int value);
    @(negedge clk);
    cfg.vid = vref_t'(value);
  endtask

  task automatic set_cmd(input ref_cmd_e value);
    @(negedge clk);
    cmd = value;
  endtask

  // Waits for at_target and checks the clock count from the start clock
  task automatic expect_arrival(input longint unsigned start, input longint clocks,
                                input string where);
    step(3 - (cycle - start));
    while (!status.at_target) begin
      if (cycle - start > clocks + 10) fail($sformatf("%s: target not reached", where));
      step();
    end
    if (cycle - start != clocks) begin
      fail($sformatf(
           "%s: target reached after %0d clocks, expected %0d", where, cycle - start, clocks));
    end
  endtask

  // Reference model, one variable per stage and all updated together
  int m_vid;
  logic m_range_error;
  int m_avp;
  int m_target;
  longint m_r;
  ref_cmd_e m_previous_cmd;
  logic m_moving;
  int m_vref_out;
  int m_target_out;
  logic m_at_target_out;
  logic m_moving_out;
  logic m_vid_up;
  logic m_rise_mark;
  logic m_vid_rise;

  function automatic longint approach(input longint r, input longint goal, input longint rate);
    if (r < goal) return (r + rate > goal) ? goal : r + rate;
    if (r > goal) return (r - rate < goal) ? goal : r - rate;
    return r;
  endfunction

  always @(posedge clk or negedge dut_rst_n) begin
    longint next_r;
    int avp_in;
    int avp_step;
    int vid_in;
    if (!dut_rst_n) begin
      m_vid = BootVid;
      m_range_error = 1'b0;
      m_avp = 0;
      m_target = BootVid;
      m_r = 0;
      m_previous_cmd = REF_ZERO;
      m_moving = 1'b0;
      m_vref_out = 0;
      m_target_out = BootVid;
      m_at_target_out = 1'b0;
      m_moving_out = 1'b0;
      m_vid_up = 1'b0;
      m_rise_mark = 1'b0;
      m_vid_rise = 1'b0;
    end else begin
      // Output stage first, from the old values
      m_vref_out = int'(m_r / One);
      m_target_out = m_target;
      m_at_target_out = m_r == longint'(m_target) * One;
      m_moving_out = m_moving;

      // VID rise from the r, target and VID of the ending clock
      m_vid_rise = (cmd == REF_TRACK || cmd == REF_SOFT_START) && (m_rise_mark || m_vid_rise) &&
          m_r < longint'(m_target) * One;
      m_rise_mark = m_vid_up;
      vid_in = int'(cfg.vid);
      m_vid_up = vid_in >= VidLow && vid_in <= VidHigh && vid_in > m_vid;

      case (cmd)
        REF_ZERO: next_r = 0;
        REF_SOFT_START: begin
          if (m_previous_cmd != REF_SOFT_START) next_r = 0;
          else next_r = approach(m_r, longint'(m_target) * One, longint'(cfg.soft_start_rate));
        end
        REF_TRACK: next_r = approach(m_r, longint'(m_target) * One, longint'(cfg.slew_rate));
        REF_SOFT_STOP: next_r = approach(m_r, 0, longint'(cfg.soft_stop_rate));
        default: next_r = m_r;
      endcase
      m_moving = next_r != m_r;
      m_r = next_r;
      m_previous_cmd = cmd;

      m_target = m_vid > m_avp ? m_vid - m_avp : 0;

      vid_in = int'(cfg.vid);
      m_range_error = vid_in < VidLow || vid_in > VidHigh;
      if (!m_range_error) m_vid = vid_in;

      avp_in   = int'(avp);
      avp_step = avp_in > m_avp ? avp_in - m_avp : m_avp - avp_in;
      if (avp_step > int'(cfg.avp_hysteresis)) m_avp = avp_in;
    end
  end

  // Every clock is compared at the falling edge
  always @(negedge clk) begin
    if (!dut_rst_n) begin
      if (vref !== '0 || status.vref !== '0 || status.at_target !== 1'b0 ||
          status.moving !== 1'b0 || status.vid_range_error !== 1'b0 ||
          status.target !== BootVid || vid_rise !== 1'b0) begin
        fail($sformatf("outputs not at reset values during reset, cycle %0d", cycle));
      end
    end else begin
      checked_cycles++;
      if ($isunknown({vref, status, vid_rise})) fail($sformatf("unknown output, cycle %0d", cycle));
      if (int'(vref) != m_vref_out || int'(status.vref) != m_vref_out) begin
        fail($sformatf("vref %0d, expected %0d, cycle %0d", vref, m_vref_out, cycle));
      end
      if (int'(status.target) != m_target_out) begin
        fail($sformatf("target %0d, expected %0d, cycle %0d", status.target, m_target_out, cycle));
      end
      if (status.at_target != m_at_target_out) begin
        fail($sformatf(
             "at_target %b, expected %b, cycle %0d", status.at_target, m_at_target_out, cycle));
      end
      if (status.moving != m_moving_out) begin
        fail($sformatf("moving %b, expected %b, cycle %0d", status.moving, m_moving_out, cycle));
      end
      if (status.vid_range_error != m_range_error) begin
        mismatch("vid_range_error", int'(status.vid_range_error), int'(m_range_error));
      end
      if (vid_rise != m_vid_rise) begin
        fail($sformatf("vid_rise %b, expected %b, cycle %0d", vid_rise, m_vid_rise, cycle));
      end
      if (vid_rise) rise_clocks++;
    end
  end

  // Direction checks on vref_o, independent of the model
  int watch_goal = -1;
  int watch_direction = 0;
  int last_vref = 0;

  // Checked at the rising edge to stay clear of the stimulus at the falling edge
  always @(posedge clk) begin
    if (dut_rst_n && watch_direction != 0) begin
      if (watch_direction > 0 && (int'(vref) < last_vref || int'(vref) > watch_goal)) begin
        fail($sformatf("vref %0d after %0d, rising to %0d", vref, last_vref, watch_goal));
      end
      if (watch_direction < 0 && (int'(vref) > last_vref || int'(vref) < watch_goal)) begin
        fail($sformatf("vref %0d after %0d, falling to %0d", vref, last_vref, watch_goal));
      end
    end
    last_vref = int'(vref);
  end

  task automatic watch(input int direction, input int goal);
    watch_direction = direction;
    watch_goal = goal;
    last_vref = int'(vref);
  endtask

  // Tests
  task automatic test_soft_start_ramp();
    longint unsigned start;
    set_cmd(REF_ZERO);
    step(20);
    watch(1, BootVid);
    set_cmd(REF_SOFT_START);
    start = cycle;
    step(2);
    if (vref != 0) fail("soft start did not begin from zero");
    expect_arrival(start, ramp_clocks(longint'(BootVid) * One, longint'(cfg.soft_start_rate)) + 2,
                   "soft start");
    if (int'(vref) != BootVid) fail("vref not at the boot VID after soft start");
    step(100);
    if (status.moving || !status.at_target) fail("reference moved after arrival");
    watch(0, 0);
  endtask

  // Ramps a reference already at target to a new VID under REF_TRACK
  task automatic track_to(input int vid, input longint rate, input string where);
    int from;
    from = int'(status.target);
    cfg.slew_rate = rate_t'(rate);
    watch(vid >= from ? 1 : -1, vid);
    set_vid(vid);
    expect_arrival(cycle, ramp_clocks(longint'(vid > from ? vid - from : from - vid) * One, rate
                   ) + 3, where);
    watch(0, 0);
  endtask

  task automatic start_at_target();
    cfg.soft_start_rate = 16'hFFFF;
    set_cmd(REF_SOFT_START);
    step(3000);
    set_cmd(REF_TRACK);
    step(4);
    if (!status.at_target) fail("not at target after a fast soft start");
  endtask

  task automatic test_exact_rate();
    start_at_target();
    track_to(1281, 1, "one code at rate 1");
    track_to(1280, 1, "one code down at rate 1");
    track_to(1287, 5461, "7 codes up at 5461");
    track_to(1280, 5461, "7 codes down at 5461");
    track_to(1380, 65535, "100 codes up at 65535");
    track_to(1280, 32768, "100 codes down at 32768");
    track_to(1333, 12345, "53 codes up at 12345");
    track_to(1300, 40000, "33 codes down at 40000");
  endtask

  task automatic test_vid_slew();
    start_at_target();
    track_to(VidHigh, CfgDefault.ref_gen.slew_rate, "slew up to 1920");
    track_to(VidLow, CfgDefault.ref_gen.slew_rate, "slew down to 960");
    track_to(1500, CfgDefault.ref_gen.slew_rate, "slew up to 1500");
  endtask

  task automatic test_retarget_ramp();
    longint r_now;
    start_at_target();
    cfg.slew_rate = 16'd20000;

    // Up to 1920, turned around halfway down to 1000, then up again to 1100
    watch(1, VidHigh);
    set_vid(VidHigh);
    step(1500);
    r_now = longint'(vref);
    watch(0, 0);
    set_vid(1000);
    step(4);
    watch(-1, 1000);
    step(2200);
    watch(0, 0);
    if (int'(vref) >= 1100) fail("ramp down too slow for the retarget case");
    set_vid(1100);
    step(4);
    watch(1, 1100);
    while (!status.at_target) step();
    watch(0, 0);
    if (int'(vref) != 1100 || r_now <= 1280) fail("retarget did not settle at 1100");

    // New target behind the ramp position
    set_vid(1900);
    step(200);
    set_vid(1120);
    watch(0, 0);
    step(4);
    watch(-1, 1120);
    while (!status.at_target) step();
    watch(0, 0);
  endtask

  task automatic test_soft_stop();
    start_at_target();
    watch(-1, 0);
    set_cmd(REF_SOFT_STOP);
    step(3);
    while (status.moving) step();
    if (vref != 0) fail("soft stop ended away from zero");
    step(100);
    if (status.moving || vref != 0) fail("moving after soft stop reached zero");
    watch(0, 0);

    // Exact count at the default rate
    cfg.soft_start_rate = 16'hFFFF;
    set_cmd(REF_SOFT_START);
    step(3000);
    cfg.soft_stop_rate = CfgDefault.ref_gen.soft_stop_rate;
    set_cmd(REF_SOFT_STOP);
    begin
      longint unsigned start;
      longint expected;
      start = cycle;
      expected = ramp_clocks(longint'(BootVid) * One, longint'(cfg.soft_stop_rate));
      step(2);
      while (status.moving || cycle - start < 3) step();
      if (cycle - start != expected + 2) begin
        fail($sformatf("soft stop took %0d clocks, expected %0d", cycle - start - 2, expected));
      end
      if (vref != 0) fail("soft stop ended away from zero");
    end
  endtask

  task automatic test_zero_hold();
    int held;
    cfg.soft_start_rate = 16'd30000;
    set_cmd(REF_SOFT_START);
    step(600);

    // Hold mid-ramp
    set_cmd(REF_HOLD);
    step(2);
    held = int'(vref);
    if (held == 0 || held == BootVid) fail("hold not taken mid-ramp");
    step(1);
    for (int i = 0; i < 100; i++) begin
      step();
      if (int'(vref) != held || status.moving) fail("reference moved in REF_HOLD");
    end

    // Soft start again after the hold restarts from zero
    set_cmd(REF_SOFT_START);
    step(2);
    if (vref != 0) fail("soft start after REF_HOLD did not restart from zero");
    step(600);

    // Zero at once, seen two clocks later
    set_cmd(REF_ZERO);
    step(1);
    if (vref == 0) fail("vref already zero one clock after REF_ZERO");
    step(1);
    if (vref != 0) fail("vref not zero two clocks after REF_ZERO");
    step(50);

    // Track after hold keeps going from the held value
    set_cmd(REF_SOFT_START);
    step(300);
    set_cmd(REF_HOLD);
    step(50);
    held = int'(vref);
    cfg.slew_rate = 16'd30000;
    watch(1, BootVid);
    set_cmd(REF_TRACK);
    step(1);
    if (int'(vref) != held) fail("track did not start from the held value");
    while (!status.at_target) step();
    watch(0, 0);
  endtask

  task automatic test_vid_range();
    int bad[] = '{959, 1921, 0, 2047, 100};
    start_at_target();
    foreach (bad[i]) begin
      set_vid(bad[i]);
      step(1);
      if (!status.vid_range_error) fail($sformatf("VID %0d not flagged", bad[i]));
      step(4);
      if (status.target != BootVid) fail($sformatf("VID %0d taken", bad[i]));
    end
    cfg.slew_rate = 16'hFFFF;
    set_vid(VidLow);
    step(1);
    if (status.vid_range_error) fail("VID 960 flagged");
    while (!status.at_target || status.target != VidLow) step();
    set_vid(VidHigh);
    step(5);
    if (status.target != VidHigh) fail("VID 1920 not taken");
    set_vid(1930);
    step(5);
    if (status.target != VidHigh || !status.vid_range_error) fail("VID 1930 taken");
  endtask

  task automatic expect_target(input int expected, input string where);
    step(4);
    if (int'(status.target) != expected) begin
      fail($sformatf("%s: target %0d, expected %0d", where, status.target, expected));
    end
  endtask

  task automatic test_avp_hysteresis();
    start_at_target();
    cfg.slew_rate = 16'hFFFF;
    cfg.avp_hysteresis = 4'd1;
    avp = 9'd1;
    expect_target(BootVid, "AVP +1 at hysteresis 1");
    avp = 9'd2;
    expect_target(BootVid - 2, "AVP +2 at hysteresis 1");
    avp = 9'd3;
    expect_target(BootVid - 2, "AVP 3 after 2");
    avp = 9'd1;
    expect_target(BootVid - 2, "AVP 1 after 2");
    avp = 9'd0;
    expect_target(BootVid, "AVP 0 after 2");

    cfg.avp_hysteresis = 4'd0;
    avp = 9'd1;
    expect_target(BootVid - 1, "AVP 1 at hysteresis 0");

    cfg.avp_hysteresis = 4'd15;
    avp = 9'd16;
    expect_target(BootVid - 1, "AVP 16 at hysteresis 15");
    avp = 9'd17;
    expect_target(BootVid - 17, "AVP 17 at hysteresis 15");
    avp = 9'd511;
    expect_target(BootVid - 511, "AVP 511");
    cfg.vid = vref_t'(VidLow);
    expect_target(VidLow - 511, "VID 960 with AVP 511");
    while (!status.at_target) step();
  endtask

  task automatic test_reset_mid_ramp();
    for (int round = 0; round < 4; round++) begin
      cfg.soft_start_rate = rate_t'(2000 + random_below(20000));
      set_cmd(REF_SOFT_START);
      step(200 + random_below(2000));
      if (round[0]) set_cmd(REF_TRACK);
      step(random_below(50));
      #(1 + random_below(2 * HalfPeriod - 2));
      rst_pin_n = 1'b0;
      #(1);
      if (vref != 0 || status.vref != 0 || status.moving) fail("reset did not clear at once");
      step(1 + random_below(4));
      rst_pin_n = 1'b1;
      wait (dut_rst_n);

      // Soft start in the first clock after reset
      @(negedge clk);
      cmd = REF_SOFT_START;
      step(2);
      if (vref != 0) fail("ramp after reset did not start from zero");
      step(200);
      if (vref == 0) fail("no ramp after reset");
    end
  endtask

  // Clocks with vid_rise_o high after clock rise_from
  longint unsigned rise_from = 0;
  longint unsigned rise_first = 0;
  longint unsigned rise_last = 0;
  longint unsigned rise_high = 0;

  always @(negedge clk) begin
    if (dut_rst_n && vid_rise && cycle > rise_from) begin
      if (rise_high == 0) rise_first = cycle;
      rise_last = cycle;
      rise_high++;
    end
  end

  // Counts rises from the present clock on
  task automatic watch_rise();
    rise_from  = cycle;
    rise_first = 0;
    rise_last  = 0;
    rise_high  = 0;
  endtask

  // One unbroken rise from clock from to clock to, both relative to start
  task automatic expect_rise(input longint unsigned start, input longint from, input longint to,
                             input string where);
    while (cycle < start + to + 4) step();
    if (rise_high != to - from + 1 || rise_first != start + from || rise_last != start + to) begin
      fail($sformatf(
           "%s: vid_rise high %0d clocks from t + %0d to t + %0d, expected t + %0d to t + %0d",
           where,
           rise_high,
           rise_first - start,
           rise_last - start,
           from,
           to
           ));
    end
  endtask

  task automatic expect_no_rise(input longint unsigned last_clock, input string where);
    watch_rise();
    while (cycle < last_clock) step();
    if (rise_high != 0) fail($sformatf("%s: vid_rise high for %0d clocks", where, rise_high));
  endtask

  // The status lags r by a clock, and the target by two after a VID write
  task automatic settle_at_target();
    step(4);
    while (!status.at_target) step();
    step(4);
  endtask

  // The example of the specification, and the same rise at the reset rate
  task automatic test_vid_rise_example();
    longint unsigned start;
    longint steps;
    start_at_target();
    cfg.slew_rate = 16'd683;
    set_vid(1600);
    start = cycle;
    watch_rise();
    expect_rise(start, 3, 30708, "1280 to 1600 at rate 683");
    if (int'(vref) != 1600 || !status.at_target) fail("not at 1600 after the rise");

    cfg.slew_rate = CfgDefault.ref_gen.slew_rate;
    set_vid(VidHigh);
    start = cycle;
    watch_rise();
    steps = ramp_clocks(longint'(VidHigh - 1600) * One, longint'(cfg.slew_rate));
    expect_rise(start, 3, steps + 2, "1600 to 1920 at the reset rate");

    // Down, and a VID written again to the value in force
    set_vid(1280);
    expect_no_rise(cycle + 8000, "slew down to 1280");
    settle_at_target();
    set_vid(1280);
    expect_no_rise(cycle + 20, "VID written to its own value");

    // One code at the largest rate takes two steps
    cfg.slew_rate = 16'd65535;
    set_vid(1281);
    start = cycle;
    watch_rise();
    expect_rise(start, 3, ramp_clocks(One, longint'(cfg.slew_rate)) + 2, "one code at rate 65535");
  endtask

  // AVP moves never start a rise, and move the end of one under way
  task automatic test_vid_rise_avp();
    longint unsigned start;
    longint unsigned moved;
    start_at_target();
    cfg.slew_rate = CfgDefault.ref_gen.slew_rate;
    cfg.avp_hysteresis = 4'd0;

    avp = 9'd200;
    expect_no_rise(cycle + 3000, "AVP 200, target down");
    avp = 9'd0;
    expect_no_rise(cycle + 500, "AVP back to 0, target up");

    // A VID out of range is not a higher VID, even with r below the goal
    set_vid(VidHigh + 50);
    expect_no_rise(cycle + 500, "VID 1970 while the AVP move climbs");
    set_vid(1280);
    expect_no_rise(cycle + 2000, "VID 1280 written again");
    settle_at_target();

    // Goal lowered during the rise, still above r
    set_vid(1600);
    start = cycle;
    watch_rise();
    step(1000);
    avp = 9'd100;
    expect_rise(start, 3, ramp_clocks(220 * One, longint'(cfg.slew_rate)) + 2,
                "rise to 1600 cut to 1500 by AVP 100");
    settle_at_target();

    // Goal raised during the rise
    set_vid(1280);
    settle_at_target();
    set_vid(1600);
    start = cycle;
    watch_rise();
    step(500);
    avp = 9'd0;
    expect_rise(start, 3, ramp_clocks(420 * One, longint'(cfg.slew_rate)) + 2,
                "rise from 1180 to 1500 raised to 1600 by AVP 0");
    settle_at_target();

    // Goal taken below r, the rise ends in the clock after the target changes
    set_vid(1280);
    settle_at_target();
    set_vid(1600);
    step(2000);
    @(negedge clk);
    avp   = 9'd300;
    moved = cycle;
    step(2);
    if (!vid_rise) fail("rise ended before the AVP move reached the target");
    step(1);
    if (vid_rise) fail("rise did not end after an AVP move below r");
    expect_no_rise(moved + 4000, "after the AVP move below r");
  endtask

  // A VID lowered or raised again during the rise
  task automatic test_vid_rise_lowered();
    longint unsigned start;
    longint unsigned lowered;
    start_at_target();
    cfg.slew_rate = CfgDefault.ref_gen.slew_rate;

    // Below r, the rise ends in the clock after the target changes
    set_vid(1600);
    step(1000);
    set_vid(1300);
    lowered = cycle;
    step(2);
    if (!vid_rise) fail("rise ended before the lower VID reached the target");
    step(1);
    if (vid_rise) fail("rise did not end after the VID fell below r");
    expect_no_rise(lowered + 2000, "slew down after the lowered VID");
    settle_at_target();

    // A new rise after the slew down
    set_vid(1400);
    step(500);
    if (!vid_rise) fail("no rise from 1300 to 1400");
    settle_at_target();

    // Still above r, the rise goes on to the lower goal
    set_vid(1600);
    start = cycle;
    watch_rise();
    step(300);
    set_vid(1500);
    expect_rise(start, 3, ramp_clocks(100 * One, longint'(cfg.slew_rate)) + 2,
                "rise to 1600 lowered to 1500");
    settle_at_target();

    // Raised again, and an out-of-range VID that is not taken
    set_vid(1600);
    start = cycle;
    watch_rise();
    step(300);
    set_vid(1700);
    step(300);
    set_vid(VidHigh + 100);
    step(300);
    set_vid(VidLow - 10);
    expect_rise(start, 3, ramp_clocks(200 * One, longint'(cfg.slew_rate)) + 2,
                "rise to 1600 raised to 1700, then out-of-range VIDs");
  endtask

  // A command other than REF_TRACK or REF_SOFT_START ends the rise and never starts one
  task automatic test_vid_rise_command();
    longint unsigned start;
    longint unsigned held;
    ref_cmd_e others[4] = '{REF_ZERO, REF_SOFT_START, REF_SOFT_STOP, REF_HOLD};
    start_at_target();
    cfg.slew_rate = CfgDefault.ref_gen.slew_rate;

    // Hold ends it in the next clock, and tracking again does not bring it back
    set_vid(1600);
    step(500);
    set_cmd(REF_HOLD);
    held = cycle;
    if (!vid_rise) fail("no rise before the hold");
    step(1);
    if (vid_rise) fail("rise did not end in the clock after REF_HOLD");
    step(100);
    set_cmd(REF_TRACK);
    expect_no_rise(held + 5000, "track again after the hold");
    if (!status.at_target) fail("not at 1600 after the hold");

    // VID raised under REF_HOLD, tracked from the marked clock on
    set_cmd(REF_HOLD);
    set_vid(1700);
    start = cycle;
    watch_rise();
    step(2);
    cmd = REF_TRACK;
    expect_rise(start, 3, ramp_clocks(100 * One, longint'(cfg.slew_rate)) + 2,
                "REF_TRACK from the marked clock");
    settle_at_target();

    // One clock later misses the mark
    set_cmd(REF_HOLD);
    set_vid(1800);
    start = cycle;
    watch_rise();
    step(3);
    cmd = REF_TRACK;
    expect_no_rise(start + 3000, "REF_TRACK one clock after the marked clock");
    settle_at_target();

    // Rises under soft start and soft stop
    set_cmd(REF_ZERO);
    set_vid(1280);
    step(5);
    cfg.soft_start_rate = 16'd30000;
    set_cmd(REF_SOFT_START);
    step(500);
    set_vid(1500);
    step(3);
    if (!vid_rise) fail("no rise from a VID raised during soft start");
    set_cmd(REF_TRACK);
    while (vid_rise) step(1);
    if (vref != vref_t'(1500)) fail($sformatf("soft-start rise ended at %0d, not at 1500", vref));
    settle_at_target();
    set_cmd(REF_SOFT_STOP);
    step(100);
    set_vid(1600);
    expect_no_rise(cycle + 3000, "VID raised during soft stop");

    // A rise under way when the command changes to each of the others
    for (int other = 0; other < 4; other++) begin
      start_at_target();
      set_vid(other[0] ? 1280 : 1600);
      settle_at_target();
      set_vid(other[0] ? 1600 : 1900);
      step(200);
      if (!vid_rise) fail($sformatf("no rise before %s", others[other].name()));
      set_cmd(others[other]);
      step(1);
      if (others[other] == REF_SOFT_START) begin
        if (!vid_rise) fail("rise did not carry through REF_SOFT_START");
      end else begin
        if (vid_rise) fail($sformatf("rise did not end in the clock after %s", others[other].name()));
        expect_no_rise(cycle + 100, others[other].name());
      end
    end
  endtask

  task automatic test_random();
    ref_cmd_e cmds[] = '{REF_ZERO, REF_SOFT_START, REF_TRACK, REF_SOFT_STOP, REF_HOLD};
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      case (random_below(
          8
      ))
        0: cmd = cmds[random_below(5)];
        1: cfg.vid = vref_t'(random_below(8) == 0 ? random_below(2048) : 900 + random_below(1100));
        2: avp = avp_t'(random_below(4) == 0 ? random_below(512) : random_below(6));
        3: cfg.avp_hysteresis = 4'(random_below(4));
        4: begin
          cfg.slew_rate = rate_t'(random_below(65536));
          cfg.soft_start_rate =
              rate_t'(random_below(4) == 0 ? random_below(4) : random_below(65536));
          cfg.soft_stop_rate = rate_t'(random_below(65536));
        end
        default: cmd = random_below(3) == 0 ? REF_TRACK : cmd;
      endcase
      step(random_below(300));
    end
  endtask

  initial begin
    watchdog_clocks = CycleLimit;
    read_test_args("soft_start_ramp", 1);
    cfg = CfgDefault.ref_gen;

    repeat (3) @(negedge clk);
    rst_pin_n = 1'b1;
    wait (dut_rst_n);

    case (test_name)
      "soft_start_ramp": test_soft_start_ramp();
      "exact_rate": test_exact_rate();
      "vid_slew": test_vid_slew();
      "retarget_ramp": test_retarget_ramp();
      "soft_stop": test_soft_stop();
      "zero_hold": test_zero_hold();
      "vid_range": test_vid_range();
      "avp_hysteresis": test_avp_hysteresis();
      "reset_mid_ramp": test_reset_mid_ramp();
      "vid_rise_example": test_vid_rise_example();
      "vid_rise_avp": test_vid_rise_avp();
      "vid_rise_lowered": test_vid_rise_lowered();
      "vid_rise_command": test_vid_rise_command();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    step(8);
    if (checked_cycles == 0) fail("no clock was checked");
    $display("%0d clocks checked, %0d with vid_rise_o high", checked_cycles, rise_clocks);
    finish_test();
  end

endmodule
// verilator coverage_on
