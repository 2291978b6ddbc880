// Unit testbench of the compensator and the coefficient banks
`timescale 1ps / 1ps

module tb_compensator;
  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int unsigned HalfPeriod = 1302;
  localparam int unsigned UpdateClocks = 64;
  localparam int unsigned Latency = 9;

  // Real-valued design of the default compensator, from dv/scripts/comp_design.py
  localparam real DesignKp = 1.25;
  localparam real DesignKi = 0.0225;
  localparam real DesignKd = 13.0;
  localparam real DesignKf = 0.6;
  localparam real UpdateRate = 6.0e6;
  localparam real Pi = 3.14159265358979323846;

  typedef struct {
    longint entry_cycle;
    longint u;
    bit sat_high;
    bit sat_low;
    bit bank;
    update_kind_e kind;
    int shift;
    longint u_before;
    bit step_checked;
    longint integ;
    longint deriv;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Compensator side
  comp_cfg_t cfg;
  pid_coef_t [1:0] tb_coef;
  logic tb_bank = 1'b0;
  logic link_bank = 1'b0;
  logic x_valid = 1'b0;
  dec_t x_data = '0;
  logic run = 1'b0;
  logic hold = 1'b0;
  vref_t vref = '0;
  logic duty_valid;
  duty_t duty;
  comp_status_t status;

  // Coefficient bank side, and the cycle start and count for the gain shift
  logic cycle_start = 1'b0;
  phase_count_t active_count = 4'd8;
  logic swap_req = 1'b0;
  logic wr_valid = 1'b0;
  coef_write_t wr = '0;
  logic wr_done;
  logic wr_refused;
  logic active_bank;
  pid_coef_t [1:0] bank_coef;

  pid_coef_t [1:0] comp_coef;
  logic comp_bank;
  assign comp_coef = link_bank ? bank_coef : tb_coef;
  assign comp_bank = link_bank ? active_bank : tb_bank;

  always #(HalfPeriod) clk = ~clk;

  bvr_coef_bank u_coef_bank (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cycle_start_i    (cycle_start),
      .swap_req_i       (swap_req),
      .coef_wr_valid_i  (wr_valid),
      .coef_wr_i        (wr),
      .coef_wr_done_o   (wr_done),
      .coef_wr_refused_o(wr_refused),
      .active_bank_o    (active_bank),
      .bank_coef_o      (bank_coef)
  );

  bvr_compensator u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .bank_coef_i   (comp_coef),
      .active_bank_i (comp_bank),
      .cycle_start_i (cycle_start),
      .active_count_i(active_count),
      .x_valid_i     (x_valid),
      .x_data_i      (x_data),
      .run_i         (run),
      .hold_i        (hold),
      .vref_i        (vref),
      .duty_valid_o  (duty_valid),
      .duty_o        (duty),
      .status_o      (status)
  );

  string out_dir;
  longint cycle = 0;
  int checks = 0;
  int preload_checks = 0;
  int preload_skips = 0;

  // Random numbers on a fixed seed
  function automatic int unsigned rand_below(int unsigned bound);
    /*verilator no_inline_task*/
    return $urandom % bound;
  endfunction

  function automatic int rand_range(int lo, int hi);
    /*verilator no_inline_task*/
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  `include "bvr_tb_report.svh"

  // Gain shift for N active phases, as the specification tabulates it
  function automatic int expected_shift(int count);
    /*verilator no_inline_task*/
    if (count <= 1) return 3;
    if (count == 2) return 2;
    if (count <= 4) return 1;
    return 0;
  endfunction

  // Shared reference model, fed with the inputs of each entry clock
  compensator_model model = new();
  bit hold_since_entry;
  longint u_min_prev;
  longint u_max_prev;

  function automatic void model_reset();
    model.reset();
    hold_since_entry = 1'b0;
    u_min_prev = 0;
    u_max_prev = 0;
  endfunction

  function automatic expect_t predict();
    expect_t result;
    update_in_t in;
    update_out_t out;

    model.cfg = cfg;
    model.bank_coef[0] = comp_coef[0];
    model.bank_coef[1] = comp_coef[1];
    in.x = int'(x_data);
    in.run = run;
    in.hold = hold;
    in.hold_seen = hold_since_entry;
    in.bank = comp_bank;
    in.vref = int'(vref);
    result.u_before = model.u_prev;
    result.shift = model.gain_shift;
    out = model.update(in);

    result.u = out.u;
    result.sat_high = out.sat_high;
    result.sat_low = out.sat_low;
    result.bank = comp_bank;
    result.kind = out.kind;
    result.integ = out.i;
    result.deriv = out.d;

    // The 1 LSB step holds only while the limits stay put and the previous u lies inside them
    result.step_checked = out.kind inside {UPDATE_EXIT, UPDATE_SWAP} &&
        model.u_min() == u_min_prev && model.u_max() == u_max_prev &&
        result.u_before >= model.u_min() && result.u_before <= model.u_max();

    u_min_prev = model.u_min();
    u_max_prev = model.u_max();
    hold_since_entry = 1'b0;
    return result;
  endfunction

  // Entry monitor and output checker
  expect_t pending[$];
  longint outputs[$];
  update_kind_e kinds[$];
  int shifts[$];
  longint integ_min_seen = AccMax;
  longint integ_max_seen = AccMin;
  longint deriv_peak = 0;

  always @(posedge clk) begin : comp_monitor
    expect_t expected;
    longint  step;
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_reset();
      pending.delete();
    end else begin
      if (hold) hold_since_entry = 1'b1;
      if (x_valid) begin
        pending.push_back(predict());
        pending[$].entry_cycle = cycle;
      end
      model.tick_gain(cycle_start || hold, int'(active_count));

      if (duty_valid) begin
        if (pending.size() == 0) begin
          fail("duty strobe without an update");
        end else begin
          expected = pending.pop_front();
          checks++;
          if (cycle - expected.entry_cycle != Latency) begin
            fail($sformatf("duty strobe %0d clocks after its entry", cycle - expected.entry_cycle));
          end
          if (longint'(duty) != expected.u) begin
            fail($sformatf("u %0d, model %0d (%s)", duty, expected.u, kind_name(expected.kind)));
          end
          if (longint'(status.duty) != expected.u || status.sat_high != expected.sat_high ||
              status.sat_low != expected.sat_low || status.bank != expected.bank) begin
            fail($sformatf(
                 "status %p, model u %0d sat %b%b bank %b (%s)",
                 status,
                 expected.u,
                 expected.sat_high,
                 expected.sat_low,
                 expected.bank,
                 kind_name(
                     expected.kind
                 )
                 ));
          end
          if (expected.step_checked) begin
            step = longint'(duty) - expected.u_before;
            preload_checks++;
            if (step > 1 || step < -1) begin
              fail($sformatf("%s preload moved u by %0d", kind_name(expected.kind), step));
            end
          end else if (expected.kind inside {UPDATE_EXIT, UPDATE_SWAP}) begin
            preload_skips++;
          end
          if (expected.deriv > deriv_peak) deriv_peak = expected.deriv;
          if (-expected.deriv > deriv_peak) deriv_peak = -expected.deriv;
          if (expected.integ < integ_min_seen) integ_min_seen = expected.integ;
          if (expected.integ > integ_max_seen) integ_max_seen = expected.integ;
          outputs.push_back(longint'(duty));
          kinds.push_back(expected.kind);
          shifts.push_back(expected.shift);
        end
      end
      if (pending.size() > 0 && cycle - pending[0].entry_cycle > Latency) begin
        fail("update without a duty strobe");
        void'(pending.pop_front());
      end
    end
  end

  // Coefficient bank checker
  coef_bank_model bank_model = new();
  int bank_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_model.reset();
    end else begin
      bank_checks++;
      if (active_bank != bank_model.active || bank_coef != {bank_model.bank_coef[1],
                                                            bank_model.bank_coef[0]} ||
          wr_done != bank_model.done || wr_refused != bank_model.refused) begin
        fail($sformatf(
             "bank outputs active %b done %b refused %b, model %b %b %b",
             active_bank,
             wr_done,
             wr_refused,
             bank_model.active,
             bank_model.done,
             bank_model.refused
             ));
      end
      bank_model.tick(cycle_start, swap_req, wr_valid, wr);
    end
  end

  // Stimulus helpers, inputs change on the falling edge
  task automatic clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(int x, int spacing = UpdateClocks);
    @(negedge clk);
    x_valid = 1'b1;
    x_data  = dec_t'(x);
    @(negedge clk);
    x_valid = 1'b0;
    clocks(spacing - 2);
  endtask

  task automatic drain();
    clocks(Latency + 4);
  endtask

  // Eighty updates at x = 0 bleed any hand-back offset down to the rounding
  task automatic expect_bled_out(input longint loop_integ);
    repeat (80) send(0);
    drain();
    if (model.offset < -3 || model.offset > 3 || model.integ - model.offset != loop_integ) begin
      fail($sformatf("integrator %0d with offset %0d after the bleed, expected %0d",
                     model.integ, model.offset, loop_integ));
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    x_valid = 1'b0;
    clocks(3);
    rst_n = 1'b1;
  endtask

  function automatic pid_coef_t random_coef();
    /*verilator no_inline_task*/
    pid_coef_t coef;
    coef_t values[4];
    for (int k = 0; k < 4; k++) begin
      case (rand_below(
          4
      ))
        0: values[k] = coef_t'(rand_below(256));
        1: values[k] = coef_t'(rand_below(4096));
        2: values[k] = coef_t'(rand_below(65536));
        default: values[k] = coef_t'(rand_below(2) ? 65535 : 0);
      endcase
    end
    coef.kp = values[0];
    coef.ki = values[1];
    coef.kd = values[2];
    coef.kf = values[3];
    return coef;
  endfunction

  function automatic comp_cfg_t random_limits(bit allow_inverted);
    comp_cfg_t limits;
    int lo = rand_range(0, 8191);
    int hi = rand_range(0, 8191);
    if (!allow_inverted || rand_below(8) != 0) begin
      if (lo > hi) {lo, hi} = {hi, lo};
    end
    if (rand_below(4) == 0) begin
      lo = 0;
      hi = 8191;
    end
    limits.u_min = duty_t'(lo);
    limits.u_max = duty_t'(hi);
    limits.kff   = coef_t'(rand_below(65536));
    return limits;
  endfunction

  int x_mode;
  int x_walk;

  function automatic int next_x();
    case (x_mode)
      0: return rand_range(-1024, 1023);
      1: return rand_range(-16, 16);
      2: begin
        x_walk = x_walk + rand_range(-40, 40);
        if (x_walk > 1023) x_walk = 1023;
        if (x_walk < -1024) x_walk = -1024;
        return x_walk;
      end
      default: return rand_below(2) ? 1023 : -1024;
    endcase
  endfunction

  // Random updates with stops, holds and swaps
  task automatic test_random(int segments, int updates);
    for (int segment = 0; segment < segments; segment++) begin
      tb_coef[0] = random_coef();
      tb_coef[1] = random_coef();
      cfg = random_limits(1'b0);
      vref = vref_t'(rand_below(2048));
      x_mode = rand_below(4);
      x_walk = 0;
      run = 1'b0;
      send(next_x());
      run = 1'b1;
      for (int k = 0; k < updates; k++) begin
        int spacing = rand_below(4) == 0 ? rand_range(16, 80) : UpdateClocks;
        case (rand_below(
            24
        ))
          0: hold = 1'b1;
          1: hold = 1'b0;
          2: tb_bank = !tb_bank;
          3: run = rand_below(4) != 0;
          default: ;
        endcase
        send(next_x(), spacing);
      end
      hold = 1'b0;
      send(next_x());
    end
    drain();
  endtask

  // Limits and feedforward change on every update
  task automatic test_limits(int updates);
    tb_coef[0] = random_coef();
    for (int k = 0; k < updates; k++) begin
      if (k % 200 == 0) begin
        tb_coef[0] = random_coef();
        x_mode = rand_below(4);
      end
      cfg  = random_limits(1'b1);
      vref = vref_t'(rand_below(2048));
      run  = k % 97 != 0;
      send(next_x(), rand_range(16, 70));
    end
    drain();
  endtask

  // Output pinned at either limit, integrator frozen, recovery at once
  task automatic test_saturation();
    longint integ_pinned;
    tb_coef[0] = PidCoefDefault;
    tb_coef[0].ki = 16'd20000;
    cfg.u_min = 13'd400;
    cfg.u_max = 13'd3000;
    cfg.kff = KffDefault;
    vref = 11'd1280;
    run = 1'b1;
    for (int side = 0; side < 2; side++) begin
      int drive = side == 0 ? 800 : -800;
      int limit = side == 0 ? 3000 : 400;
      // The integrator creeps up to the limit and stops within one step of it
      for (int k = 0; k < 200; k++) send(drive);

      // A larger error then pins the output with the integrator frozen
      for (int k = 0; k < 100; k++) begin
        send(drive * 5 / 4);
        if (k == 10) integ_pinned = model.integ;
      end
      drain();
      if (outputs[$] != limit) fail($sformatf("output %0d not pinned at %0d", outputs[$], limit));
      if (side == 0 && (status.sat_high !== 1'b1)) fail("sat_high not set");
      if (side == 1 && (status.sat_low !== 1'b1)) fail("sat_low not set");
      if (model.integ != integ_pinned) begin
        fail($sformatf("integrator moved while pinned: %0d to %0d", integ_pinned, model.integ));
      end

      // Reverse the error by a little and expect the integrator to follow at once
      send(-drive / 8);
      drain();
      if ((side == 0 && model.integ >= integ_pinned) || (side == 1 && model.integ <= integ_pinned))
      begin
        fail("integrator did not recover when the error reversed");
      end
      if (outputs[$] == limit) fail("output stayed pinned after the error reversed");
      $display("side %0d: pinned at %0d with I %0d, first output after reversal %0d", side, limit,
               integ_pinned >>> 16, outputs[$]);
    end
  endtask

  // Extreme coefficients and inputs, integrator kept inside its clamp
  task automatic test_integ_extreme();
    pid_coef_t extreme[4];
    extreme[0] = '{kp: 16'd0, ki: 16'hFFFF, kd: 16'hFFFF, kf: 16'hFFFF};
    extreme[1] = '{kp: 16'hFFFF, ki: 16'hFFFF, kd: 16'hFFFF, kf: 16'hFFFF};
    extreme[2] = '{kp: 16'd0, ki: 16'hFFFF, kd: 16'd0, kf: 16'd0};
    extreme[3] = '{kp: 16'd1, ki: 16'hFFFF, kd: 16'hFFFF, kf: 16'd0};
    run = 1'b1;
    for (int setting = 0; setting < 4; setting++) begin
      for (int range = 0; range < 3; range++) begin
        tb_coef[0] = extreme[setting];
        cfg.u_min  = range == 1 ? 13'd8191 : 13'd0;
        cfg.u_max  = range == 2 ? 13'd0 : 13'd8191;
        for (int k = 0; k < 200; k++) send(1023, 16);
        for (int k = 0; k < 200; k++) send(k % 2 ? 1023 : -1024, 16);
        for (int k = 0; k < 200; k++) send(-1024, 16);
        for (int k = 0; k < 100; k++) send((k / 10) % 2 ? 1023 : -1024, 16);
      end
    end

    // Preloads at the far ends of the reachable range
    tb_coef[0] = extreme[1];
    for (int side = 0; side < 2; side++) begin
      cfg.u_min = side == 0 ? 13'd8191 : 13'd0;
      cfg.u_max = cfg.u_min;
      cfg.kff = 16'hFFFF;
      vref = 11'd2047;
      run = 1'b0;
      send(0, 16);
      run = 1'b1;
      for (int k = 0; k < 50; k++) send(side == 0 ? -1024 : 1023, 16);
    end
    run = 1'b1;
    drain();
    $display("integrator range seen: %0d to %0d duty LSB (clamp +-16384)", integ_min_seen >>> 16,
             integ_max_seen >>> 16);
  endtask

  // Start preload from vref * kff
  task automatic test_start();
    for (int k = 0; k < 60; k++) begin
      longint target;
      tb_coef[0] = random_coef();
      cfg = random_limits(1'b0);
      vref = vref_t'(rand_below(2048));
      run = 1'b0;
      send(rand_range(-1024, 1023));
      run = 1'b1;
      send(rand_range(-1024, 1023));
      drain();
      target = sat((longint'(vref) * longint'(cfg.kff)) >>> 16, longint'(cfg.u_min),
                   longint'(cfg.u_max));
      if (kinds[$] != UPDATE_START || outputs[$] != target) begin
        fail($sformatf("start preload gave %0d, expected %0d", outputs[$], target));
      end
      for (int n = 0; n < 5; n++) send(rand_range(-200, 200));
    end
  endtask

  task automatic settle_random(int updates, int x_range);
    for (int k = 0; k < updates; k++) send(rand_range(-x_range, x_range));
  endtask

  function automatic void check_kind(update_kind_e expected, string what);
    if (kinds[$] != expected) begin
      fail($sformatf(
           "%s: update kind %s, expected %s", what, kind_name(kinds[$]), kind_name(expected)));
    end
  endfunction

  // Start with both limits at u, so the start preload lands there, then open the limits to top
  task automatic start_at(input duty_t u, input duty_t top = 13'd8191);
    cfg = CfgDefault.comp;
    cfg.u_min = u;
    cfg.u_max = u;
    run = 1'b0;
    send(0);
    run = 1'b1;
    send(0);
    cfg.u_min = 13'd0;
    cfg.u_max = top;
  endtask

  // Exit after a hold over several updates
  task automatic test_exit_held();
    tb_coef[0] = PidCoefDefault;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    run = 1'b1;
    for (int trial = 0; trial < 20; trial++) begin
      longint held;
      int x_held;
      settle_random(20, 300);
      @(negedge clk);
      hold = 1'b1;
      clocks(rand_range(0, 40));
      x_held = rand_range(-1024, 1023);
      for (int k = 0; k < 4; k++) begin
        send(x_held);
        drain();
        check_kind(UPDATE_HELD, "hold");
        if (k == 0) held = outputs[$];
        else if (outputs[$] != held) fail("held output moved under one x");
      end
      clocks(rand_range(0, 30));
      hold = 1'b0;
      send(rand_range(-1024, 1023));
      drain();
      check_kind(UPDATE_EXIT, "exit");
    end
  endtask

  // Repeated short holds that end with a large error. Each exit moves I by its
  // hand-back offset, and at x = 0 no update integrates, so I - O must stay at
  // the integrator of the last update before the first hold, and I returns
  // there once the offset has bled out.
  task automatic test_handback_bleed();
    longint loop_integ;

    tb_coef[0] = PidCoefDefault;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    run = 1'b1;
    for (int trial = 0; trial < 6; trial++) begin
      settle_random(20, 300);
      send(0);
      drain();
      loop_integ = model.integ - model.offset;
      for (int event_count = 0; event_count < 30; event_count++) begin
        hold = 1'b1;
        send(0);
        hold = 1'b0;
        send(trial % 2 ? rand_range(300, 1023) : rand_range(-1024, -300));
        drain();
        check_kind(UPDATE_EXIT, "exit with a large error");
        for (int k = 0; k < 3; k++) send(0);
        if (model.integ - model.offset != loop_integ) begin
          fail($sformatf("I - O moved from %0d to %0d after exit %0d", loop_integ,
                         model.integ - model.offset, event_count));
        end
      end
      if (model.offset == 0) fail("no hand-back offset left to bleed");
      expect_bled_out(loop_integ);
    end
  endtask

  // Hold with the integrator below zero and P of the held samples at most 0, so the held
  // value I - O is negative
  task automatic test_hold_negative();
    tb_coef[0] = PidCoefDefault;
    cfg = CfgDefault.comp;
    vref = 11'd0;
    for (int trial = 0; trial < 10; trial++) begin
      cfg.u_min = trial % 2 ? duty_t'(rand_range(1, 20)) : 13'd0;
      run = 1'b0;
      send(0);
      run = 1'b1;
      send(rand_range(100, 1023));
      if (model.integ >= 0) fail("integrator not below zero before the hold");
      hold = 1'b1;
      for (int k = 0; k < 3; k++) send(rand_range(-1024, 0));
      hold = 1'b0;
      send(rand_range(-200, 200));
      drain();
      check_kind(UPDATE_EXIT, "exit after a hold at negative I");
      if (outputs[$] != longint'(cfg.u_min)) begin
        fail($sformatf("exit u %0d, expected u_min %0d", outputs[$], cfg.u_min));
      end
      settle_random(5, 200);
    end
  endtask

  // Exit after a hold that falls between two entries
  task automatic test_exit_between();
    tb_coef[0] = PidCoefDefault;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    run = 1'b1;
    for (int trial = 0; trial < 20; trial++) begin
      settle_random(20, 300);
      send(rand_range(-1024, 1023), 8);
      hold = 1'b1;
      clocks(rand_range(1, 40));
      hold = 1'b0;
      clocks(10);
      send(rand_range(-1024, 1023));
      drain();
      check_kind(UPDATE_EXIT, "exit between entries");
    end
  endtask

  // Exits five updates apart. With the hold between two entries the exit hands back at the
  // previous normal u, so O = O_rest + P_prev + D_prev - P_exit and the rest of the last offset
  // carries over. With one held update the exit starts from I - O + max(P_held, 0), so
  // O = max(P_held, 0) - P_exit. Both are short of the formula by the floor of u, under 1 LSB.
  task automatic test_exit_spacing();
    tb_coef[0] = PidCoefDefault;
    for (int variant = 0; variant < 2; variant++) begin
      int carried = 0;

      // Start at u = 2000, well inside both limits
      start_at(13'd2000);
      settle_random(20, 40);
      for (int event_count = 0; event_count < 12; event_count++) begin
        int x_prev;
        int x_exit;
        longint p_prev;
        longint p_exit;
        longint p_held;
        longint offset_rest;
        longint expected;
        longint shortfall;
        string what;

        what = $sformatf("%s, exit %0d", variant == 0 ? "hold between entries" : "held update",
                         event_count);
        for (int k = 0; k < (variant == 0 ? 4 : 3); k++) begin
          x_prev = rand_range(-40, 40);
          send(x_prev);
        end
        drain();
        p_prev = hand_p(PidCoefDefault, model.gain_shift, x_prev);
        offset_rest = model.offset;
        if (variant == 0 && (outputs[$] <= 0 || outputs[$] >= 8191)) begin
          fail($sformatf("%s: previous u %0d at a limit, the case is not clean", what, outputs[$]));
        end

        if (variant == 0) begin
          expected = offset_rest + p_prev + (model.deriv_prev <<< 12);
          hold = 1'b1;
          clocks(rand_range(1, 40));
          hold = 1'b0;
          clocks(10);
        end else begin
          int x_held = rand_range(-600, 600);

          p_held = hand_p(PidCoefDefault, model.gain_shift, x_held);
          expected = p_held > 0 ? p_held : 0;
          if (model.integ - model.offset + expected < 0) begin
            fail($sformatf("%s: held value below u_min, the case is not clean", what));
          end
          hold = 1'b1;
          send(x_held);
          hold = 1'b0;
          drain();
          check_kind(UPDATE_HELD, {what, ", held update"});
        end

        x_exit = rand_range(-1024, 1023);
        p_exit = hand_p(PidCoefDefault, model.gain_shift, x_exit);
        expected -= p_exit;
        send(x_exit);
        drain();
        check_kind(UPDATE_EXIT, what);
        shortfall = expected - model.offset;
        if (shortfall < 0 || shortfall >= (64'sd1 <<< 16)) begin
          fail($sformatf("%s: O %0d, expected %0d less under 1 LSB", what, model.offset,
                         expected));
        end
        if (offset_rest >= (64'sd1 <<< 16) || offset_rest <= -(64'sd1 <<< 16)) carried++;
      end
      if (carried < 6) fail($sformatf("only %0d exits found a rest of O above 1 LSB", carried));
    end
  endtask

  // Swap preload on bank change
  task automatic test_swap();
    run = 1'b1;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    for (int trial = 0; trial < 40; trial++) begin
      tb_coef[0] = random_coef();
      tb_coef[1] = random_coef();
      if (trial % 2 == 0) tb_coef[tb_bank] = PidCoefDefault;
      settle_random(10, 200);
      @(negedge clk);
      tb_bank = !tb_bank;
      send(rand_range(-1024, 1023));
      drain();
      check_kind(UPDATE_SWAP, "swap");
      settle_random(3, 200);
    end
  endtask

  // Swap landing before, on and after the exit update
  task automatic test_swap_exit();
    run = 1'b1;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    tb_coef[0] = PidCoefDefault;
    tb_coef[1] = '{kp: 16'd9000, ki: 16'd3000, kd: 16'd6000, kf: 16'd20000};
    for (int trial = 0; trial < 30; trial++) begin
      int position = trial % 3;
      settle_random(10, 300);
      @(negedge clk);
      hold = 1'b1;
      send(rand_range(-1024, 1023));
      if (position == 0) tb_bank = !tb_bank;
      send(rand_range(-1024, 1023));
      hold = 1'b0;
      if (position == 1) tb_bank = !tb_bank;
      send(rand_range(-1024, 1023));
      drain();
      check_kind(UPDATE_EXIT, "exit");
      if (position == 2) tb_bank = !tb_bank;
      send(rand_range(-1024, 1023));
      drain();
      check_kind(position == 2 ? UPDATE_SWAP : UPDATE_NORMAL, "update after exit");
      settle_random(3, 300);
    end
  endtask

  // Swap before the offset of an exit has faded. The swap must keep O, and at
  // x = 0 nothing integrates, so I - O then stays where the swap put it.
  task automatic test_swap_handback();
    longint offset_at_swap;
    longint loop_integ;

    tb_coef[0] = PidCoefDefault;
    tb_coef[1] = '{kp: 16'd2560, ki: 16'd1475, kd: 16'd3328, kf: 16'd39322};

    // Start at mid-scale, so that no limit drops the offset
    start_at(13'd4096);

    for (int trial = 0; trial < 20; trial++) begin
      settle_random(20, 300);
      hold = 1'b1;
      send(0);
      hold = 1'b0;
      send(trial % 2 ? rand_range(300, 1023) : rand_range(-1024, -300));
      drain();
      check_kind(UPDATE_EXIT, "exit with a large error");
      for (int k = 0; k < trial % 3; k++) send(0);
      offset_at_swap = model.offset;
      if (offset_at_swap == 0) fail("no hand-back offset left at the swap");

      @(negedge clk);
      tb_bank = !tb_bank;
      send(rand_range(-1024, 1023));
      drain();
      check_kind(UPDATE_SWAP, "swap with an offset left");
      if (model.offset != offset_at_swap) begin
        fail($sformatf("swap moved O from %0d to %0d", offset_at_swap, model.offset));
      end

      loop_integ = model.integ - model.offset;
      expect_bled_out(loop_integ);
    end
  endtask

  // Preload with a large derivative pending
  task automatic test_deriv_pending();
    run = 1'b1;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    tb_coef[0] = PidCoefDefault;
    tb_coef[0].kf = 16'd60000;
    for (int trial = 0; trial < 10; trial++) begin
      int level = trial % 2 ? 900 : -900;
      settle_random(30, 20);
      send(level);
      send(level);
      if (model.deriv_prev > -16 && model.deriv_prev < 16) fail("no derivative pending");
      hold = 1'b1;
      send(-level);
      hold = 1'b0;
      send(-level);
      drain();
      check_kind(UPDATE_EXIT, "exit with derivative pending");
      for (int k = 0; k < 10; k++) send(-level + rand_range(-4, 4));
    end
  endtask

  // Limits written between a held update and the exit. The held value comes from a start
  // preload and held updates with x = 0, so we know it exactly and can also expect the
  // clamped u directly.
  task automatic test_limit_change_exit();
    tb_coef = {PidCoefDefault, PidCoefDefault};
    cfg.kff = 16'hFFFF;
    for (int trial = 0; trial < 60; trial++) begin
      int variant = trial % 6;
      int held = trial == 0 ? 1500 : rand_range(100, 2046);
      int low = 0;
      int high = 8191;
      int expected;

      case (variant)
        0: high = trial == 0 ? 1000 : rand_range(0, held - 1);
        1: high = rand_range(0, held - 1);
        2: low = rand_range(held + 1, 8191);
        3: high = rand_range(0, held - 1);
        4: high = rand_range(held + 1, 8191);
        default: begin
          low  = rand_range(0, held);
          high = rand_range(held, 8191);
        end
      endcase
      expected = held > high ? high : held < low ? low : held;

      // Start preload to the held value
      cfg.u_min = 13'd0;
      cfg.u_max = 13'd2047;
      vref = vref_t'(held + 1);
      run = 1'b0;
      send(0);
      run = 1'b1;
      for (int k = 0; k < 3; k++) send(0);

      // Variant 1 writes the limits during the hold, and the held update after it clamps u
      hold = 1'b1;
      send(0);
      if (variant == 1) begin
        cfg.u_min = duty_t'(low);
        cfg.u_max = duty_t'(high);
      end
      send(0);
      drain();
      check_kind(UPDATE_HELD, "hold");
      if (outputs[$] != (variant == 1 ? expected : held)) begin
        fail($sformatf("held u %0d, expected %0d", outputs[$], variant == 1 ? expected : held));
      end

      // Variant 3 exits at the old limits and writes them before a swap
      if (variant == 3) begin
        hold = 1'b0;
        send(0);
        cfg.u_min = duty_t'(low);
        cfg.u_max = duty_t'(high);
        tb_bank   = !tb_bank;
        send(rand_range(-1024, 1023));
        drain();
        check_kind(UPDATE_SWAP, "swap after a limit change");
      end else begin
        cfg.u_min = duty_t'(low);
        cfg.u_max = duty_t'(high);
        hold = 1'b0;
        send(rand_range(-1024, 1023));
        drain();
        check_kind(UPDATE_EXIT, "exit after a limit change");
      end
      if (outputs[$] != expected) begin
        fail($sformatf("u %0d after the limit change, expected %0d", outputs[$], expected));
      end
      settle_random(3, 200);
    end
  endtask

  // Swap timing against cycle starts
  task automatic pulse_cycle_start();
    cycle_start = 1'b1;
    @(negedge clk);
    cycle_start = 1'b0;
  endtask

  // One update with a cycle start offset clocks after its entry clock, 0 for the entry clock
  // itself and -1 for none
  task automatic send_with_start(int x, int offset);
    @(negedge clk);
    x_valid = 1'b1;
    x_data = dec_t'(x);
    cycle_start = offset == 0;
    @(negedge clk);
    x_valid = 1'b0;
    cycle_start = 1'b0;
    if (offset > 0) begin
      clocks(offset - 1);
      pulse_cycle_start();
      clocks(UpdateClocks - 3 - offset);
    end else begin
      clocks(UpdateClocks - 2);
    end
  endtask

  // Count changes, alone and on the update of a swap, a hold, an exit or a start
  task automatic test_count_change();
    int steps[] = '{1, 8, 2, 1, 3, 8, 4, 5, 6, 7, 8, 0, 8};
    tb_coef = {PidCoefDefault, PidCoefDefault};
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    run = 1'b1;
    settle_random(10, 100);

    // Each count in turn, with the cycle start in the entry clock or after it. A rise reaches
    // the entry at once, and a fall only the update after the cycle start.
    foreach (steps[k]) begin
      int shift_then = model.gain_shift;
      int shift_new = expected_shift(steps[k]);
      bit rises = steps[k] > int'(active_count);
      active_count = phase_count_t'(steps[k]);
      send_with_start(rand_range(-200, 200), k % 2 == 0 ? 0 : rand_range(1, 40));
      send(rand_range(-200, 200));
      drain();
      if (kinds[$-1] != UPDATE_NORMAL || kinds[$] != UPDATE_NORMAL) begin
        fail($sformatf("count change to %0d: updates %s and %s, expected normal", steps[k],
                       kind_name(kinds[$-1]), kind_name(kinds[$])));
      end
      if (shifts[$-1] != (rises ? shift_new : shift_then) || shifts[$] != shift_new) begin
        fail($sformatf("count change to %0d: g %0d then %0d, expected %0d then %0d", steps[k],
                       shifts[$-1], shifts[$], rises ? shift_new : shift_then, shift_new));
      end
      settle_random(6, 200);
    end

    for (int trial = 0; trial < 60; trial++) begin
      int count = trial % 2 == 0 ? (model.gain_shift == 3 ? 8 : 1) : rand_range(0, 8);
      active_count = phase_count_t'(count);
      case (trial % 4)
        // With a bank swap on the same update, under the new g for a rise and the old one for
        // a fall, which then reaches the update after the cycle start
        0: begin
          int shift_new = expected_shift(count);
          int shift_swap = count == 8 ? shift_new : model.gain_shift;
          tb_bank = !tb_bank;
          send_with_start(rand_range(-200, 200), rand_range(1, 40));
          send(rand_range(-200, 200));
          drain();
          if (kinds[$-1] != UPDATE_SWAP || kinds[$] != UPDATE_NORMAL) begin
            fail($sformatf("swap with a count change to %0d: updates %s and %s", count,
                           kind_name(kinds[$-1]), kind_name(kinds[$])));
          end
          if (shifts[$-1] != shift_swap || shifts[$] != shift_new) begin
            fail($sformatf("swap with a count change to %0d: g %0d then %0d, expected %0d then %0d",
                           count, shifts[$-1], shifts[$], shift_swap, shift_new));
          end
        end
        // Inside a hold, taken up by the exit
        1: begin
          hold = 1'b1;
          send(rand_range(0, 600));
          send_with_start(rand_range(0, 600), rand_range(0, 40));
          send(rand_range(0, 600));
          hold = 1'b0;
          send(rand_range(-300, 300));
          send(rand_range(-300, 300));
          drain();
          check_kind(UPDATE_NORMAL, "update after an exit with a count change");
        end
        // On the exit update itself
        2: begin
          hold = 1'b1;
          send(rand_range(-600, 0));
          send(rand_range(-600, 0));
          hold = 1'b0;
          clocks(rand_range(0, 20));
          pulse_cycle_start();
          send(rand_range(-300, 300));
          drain();
          check_kind(UPDATE_EXIT, "exit with a count change");
          send(rand_range(-300, 300));
          drain();
          check_kind(UPDATE_NORMAL, "update after an exit with a count change");
        end
        // While stopped, taken up by the start
        default: begin
          run = 1'b0;
          send_with_start(0, rand_range(1, 40));
          run  = 1'b1;
          vref = vref_t'(rand_range(600, 1600));
          send(rand_range(-100, 100));
          send(rand_range(-100, 100));
          drain();
          check_kind(UPDATE_NORMAL, "update after a start with a count change");
        end
      endcase
      settle_random(4, 300);
    end

    // Random counts, cycle starts, holds and swaps
    for (int k = 0; k < 600; k++) begin
      if (rand_below(8) == 0) active_count = phase_count_t'(rand_range(0, 8));
      if (rand_below(16) == 0) tb_bank = !tb_bank;
      if (rand_below(12) == 0) hold = !hold;
      send_with_start(next_x(), rand_below(3) == 0 ? rand_range(-1, 60) : -1);
    end
    hold = 1'b0;
  endtask

  // A limit written in the middle of a STEP (x_fast > 0) or RELEASE (x_fast < 0) hold, beyond
  // the held 820 + P of x_fast (845 or 913 at x_fast = 80 or 300, 820 for a negative P). After
  // the exit x_fast keeps u at the new limit, then x_inside asks the loop to leave it, and after
  // eight updates of that u must lie strictly inside the limits.
  task automatic limit_write_case(bit write_max, int limit, int x_fast, int x_inside);
    string setting = write_max ? "u_max" : "u_min";
    string mode = x_fast > 0 ? "STEP" : "RELEASE";
    string what = $sformatf("%s written to %0d during %s", setting, limit, mode);
    tb_coef = {PidCoefDefault, PidCoefDefault};
    start_at_820();
    repeat (2) send(0);

    hold = 1'b1;
    repeat (2) send(x_fast);
    if (write_max) cfg.u_max = duty_t'(limit);
    else cfg.u_min = duty_t'(limit);
    repeat (2) send(x_fast);
    drain();
    if (outputs[$] != limit)
      fail($sformatf("%s: held u %0d after the write, expected the limit", what, outputs[$]));
    hold = 1'b0;
    send(x_fast);
    drain();
    check_kind(UPDATE_EXIT, what);
    if (outputs[$] != limit)
      fail($sformatf("%s: exit u %0d, expected the limit", what, outputs[$]));
    if (outputs[$] - outputs[$-1] > 1 || outputs[$-1] - outputs[$] > 1) begin
      fail($sformatf("%s: exit moved u from %0d to %0d", what, outputs[$-1], outputs[$]));
    end

    repeat (5) send(x_fast);
    repeat (8) send(x_inside);
    drain();
    if (outputs[$] <= longint'(cfg.u_min) || outputs[$] >= longint'(cfg.u_max)) begin
      fail($sformatf(
           "%s: u %0d still at the limit eight updates after the error turned", what, outputs[$]));
    end
  endtask

  // Hand-computed u of a normal update at x after a preload at x = 0 that left I = u_start and O = 0
  function automatic longint normal_after_preload(int x, int shift, longint u_start);
    /*verilator no_inline_task*/
    longint kp = PidCoefDefault.kp << shift;
    longint ki = PidCoefDefault.ki << shift;
    longint kd = PidCoefDefault.kd << shift;
    longint p, integ_step, deriv;
    if (kp > 65535) kp = 65535;
    if (ki > 65535) ki = 65535;
    if (kd > 65535) kd = 65535;
    p = (kp * x) <<< 2;
    integ_step = (ki * x + 2) >>> 2;
    deriv = sat((kd * x + 32) >>> 6, -32768, 32767);
    return (p + (u_start <<< 16) + integ_step + (deriv <<< 12)) >>> 16;
  endfunction

  // Start preload to u = 820 with I = 820 and O = 0, then x = 0 keeps it there
  task automatic start_at_820();
    start_at(13'd820, 13'd2047);
    repeat (3) send(0);
  endtask

  // STEP from one active phase with eight populated, between two cycle starts. The set-all
  // raises the count in the clock after the hold rises, and no cycle start comes until the
  // update after the exit has been checked against g = 0 by hand.
  task automatic short_step_case(bit held_update, string what);
    longint u_exit;
    longint expected;
    active_count = 4'd1;
    pulse_cycle_start();
    start_at_820();
    if (model.gain_shift != 3) fail($sformatf("%s: g %0d before the STEP", what, model.gain_shift));

    clocks(rand_range(2, 30));
    hold = 1'b1;
    @(negedge clk);
    active_count = 4'd8;
    if (held_update) begin
      send(0);
      clocks(rand_range(0, 20));
    end else begin
      clocks(rand_range(3, 20));
    end
    hold = 1'b0;

    send(0);
    drain();
    check_kind(UPDATE_EXIT, what);
    u_exit = outputs[$];
    if (u_exit != 820) fail($sformatf("%s: exit u %0d, expected 820", what, u_exit));

    send(40);
    drain();
    check_kind(UPDATE_NORMAL, {what, ", update after the exit"});
    expected = normal_after_preload(40, 0, 820);
    if (expected == normal_after_preload(40, 3, 820)) fail({what, ": x does not tell g apart"});
    if (outputs[$] != expected) begin
      fail($sformatf("%s: u %0d after the exit, %0d expected with g = 0", what, outputs[$],
                     expected));
    end

    pulse_cycle_start();
    send(rand_range(-100, 100));
    drain();
    check_kind(UPDATE_NORMAL, {what, ", update after the next cycle start"});
    settle_random(4, 100);
  endtask

  // Derivative span and shift for each count, worked from the formulas of the specification
  // after a start preload to 820. The step of x is held for five updates, so dx stays at the
  // step for exactly the span and drops to 0 after it.
  localparam int SpanSteps = 6;

  task automatic span_case(int count, int span, int kd_shift, int shift);
    int xs[SpanSteps] = '{40, 40, 40, 40, 40, -24};
    longint history[4];
    longint kp = PidCoefDefault.kp << shift;
    longint ki = PidCoefDefault.ki << shift;
    longint kd = PidCoefDefault.kd << kd_shift;
    longint kf = PidCoefDefault.kf;
    longint integ = longint'(820) <<< 16;
    longint deriv = 0;
    longint expected;
    string what = $sformatf("%0d phases", count);

    active_count = phase_count_t'(count);
    pulse_cycle_start();
    start_at_820();
    if (model.gain_shift != shift) fail($sformatf("%s: g %0d, expected %0d", what,
                                                  model.gain_shift, shift));
    foreach (history[k]) history[k] = 0;

    foreach (xs[n]) begin
      longint x = xs[n];
      send(xs[n]);
      drain();
      check_kind(UPDATE_NORMAL, $sformatf("%s, update %0d", what, n));
      deriv = sat(((kf * deriv + (64'sd1 <<< 15)) >>> 16) + ((kd * (x - history[span-1])
                  + 32) >>> 6), -32768, 32767);
      integ = integ + ((ki * x + 2) >>> 2);
      expected = (((kp * x) <<< 2) + integ + (deriv <<< 12)) >>> 16;
      for (int k = 3; k > 0; k--) history[k] = history[k-1];
      history[0] = x;
      if (outputs[$] != expected) begin
        fail($sformatf("%s, update %0d (x %0d): u %0d, expected %0d with span %0d", what, n,
                       xs[n], outputs[$], expected, span));
      end
    end
    settle_random(3, 100);
  endtask

  task automatic test_derivative_span();
    tb_coef = {PidCoefDefault, PidCoefDefault};
    span_case(1, 4, 1, 3);
    span_case(2, 4, 0, 2);
    span_case(3, 1, 1, 1);
    span_case(4, 1, 1, 1);
    span_case(8, 1, 0, 0);
  endtask

  task automatic test_short_step();
    tb_coef = {PidCoefDefault, PidCoefDefault};
    for (int trial = 0; trial < 8; trial++) begin
      short_step_case(trial % 2 == 0, trial % 2 == 0 ? "STEP with a held update" :
                                                        "STEP between two entries");
    end
  endtask

  // Count changes at the end of a hold. A change in the last hold clock is taken by g and
  // absorbed by the exit. In the first clock after it a rise is taken at once, and a fall
  // waits for the next cycle start.
  task automatic hold_edge_case(bit last_hold_clock, int count, string what);
    int shift_then;
    int shift_new = expected_shift(count);
    bit at_once = last_hold_clock || count > int'(active_count);
    hold = 1'b1;
    send(rand_range(-300, 300));
    clocks(rand_range(0, 20));
    shift_then = model.gain_shift;
    active_count = phase_count_t'(count);
    if (last_hold_clock) @(negedge clk);
    hold = 1'b0;
    send(rand_range(-100, 100));
    drain();
    check_kind(UPDATE_EXIT, what);
    send(rand_range(-100, 100));
    drain();
    check_kind(UPDATE_NORMAL, {what, ", update after the exit"});
    if (shifts[$-1] != (at_once ? shift_new : shift_then) || shifts[$] != shifts[$-1]) begin
      fail($sformatf("%s: g %0d at the exit and %0d after it, expected %0d", what, shifts[$-1],
                     shifts[$], at_once ? shift_new : shift_then));
    end
    pulse_cycle_start();
    send(rand_range(-100, 100));
    drain();
    check_kind(UPDATE_NORMAL, {what, ", update after the next cycle start"});
    if (shifts[$] != shift_new) fail($sformatf("%s: g %0d after the next cycle start", what,
                                               shifts[$]));
    settle_random(3, 100);
  endtask

  task automatic test_hold_count_edge();
    tb_coef = {PidCoefDefault, PidCoefDefault};
    start_at_820();
    for (int trial = 0; trial < 8; trial++) begin
      bit rise = trial % 2;
      int count = model.gain_shift == 0 ? rand_range(1, 2) : 8;
      hold_edge_case(1'b1, count, "count change in the last hold clock");
      active_count = rise ? 4'd1 : 4'd8;
      pulse_cycle_start();
      settle_random(2, 100);
      count = rise ? 8 : rand_range(1, 4);
      hold_edge_case(1'b0, count, rise ? "count rise in the clock after the hold" :
                                         "count fall in the clock after the hold");
    end

    // RELEASE with the count unchanged
    for (int trial = 0; trial < 4; trial++) begin
      int shift_then = model.gain_shift;
      hold = 1'b1;
      repeat (2) send(rand_range(-600, -100));
      hold = 1'b0;
      send(rand_range(-100, 100));
      drain();
      check_kind(UPDATE_EXIT, "RELEASE exit");
      if (model.gain_shift != shift_then) fail("RELEASE changed g with the count unchanged");
      send(rand_range(-100, 100));
      pulse_cycle_start();
      send(rand_range(-100, 100));
      drain();
      check_kind(UPDATE_NORMAL, "update after a RELEASE and a cycle start");
    end
  endtask

  // Hand calculation of the loop from the formulas of the specification, for cases that stay
  // inside u_min = 0 and u_max = 2047 and never drop the offset
  localparam pid_coef_t OtherCoef = '{kp: 16'd2560, ki: 16'd3000, kd: 16'd2000, kf: 16'd20000};

  longint hand_integ;
  longint hand_offset;
  longint hand_deriv;
  longint hand_u;
  longint hand_history[4];
  int hand_shift_prev;

  function automatic longint hand_scaled(coef_t value, int shift);
    /*verilator no_inline_task*/
    return sat(longint'(value) <<< shift, 0, 65535);
  endfunction

  function automatic longint hand_p(pid_coef_t coef, int shift, int x);
    /*verilator no_inline_task*/
    return (hand_scaled(coef.kp, shift) * x) <<< 2;
  endfunction

  function automatic void hand_start(longint u_start, int shift);
    hand_integ = u_start <<< 16;
    hand_offset = 0;
    hand_deriv = 0;
    hand_u = u_start;
    foreach (hand_history[k]) hand_history[k] = 0;
    hand_shift_prev = shift;
  endfunction

  function automatic void hand_normal(int x, int shift, pid_coef_t coef, string what);
    int span = shift >= 2 ? 4 : 1;
    int kd_shift = shift == 1 || shift == 3 ? 1 : 0;
    longint p = hand_p(coef, shift, x);
    longint integ_step = (hand_scaled(coef.ki, shift) * x + 2) >>> 2;
    longint kd = hand_scaled(coef.kd, kd_shift);
    longint bleed = shift != hand_shift_prev ? hand_offset : hand_offset >>> 2;
    longint loop_u = (hand_integ - hand_offset) >>> 16;
    longint sum;
    hand_deriv = sat(((longint'(coef.kf) * hand_deriv + (64'sd1 <<< 15)) >>> 16) +
                     ((kd * (x - hand_history[span-1]) + 32) >>> 6), -32768, 32767);
    if ((loop_u > 2047 && bleed < 0) || (loop_u < 0 && bleed > 0)) begin
      fail($sformatf("%s: the hand calculation would drop the offset", what));
    end
    hand_integ = hand_integ - bleed + integ_step;
    hand_offset = hand_offset - bleed;
    sum = (p + hand_integ + (hand_deriv <<< 12)) >>> 16;
    if (sum < 0 || sum > 2047) fail($sformatf("%s: the hand calculation left the limits", what));
    hand_u = sum;
    for (int k = 3; k > 0; k--) hand_history[k] = hand_history[k-1];
    hand_history[0] = x;
    hand_shift_prev = shift;
  endfunction

  // Exit or swap preload to the previous u
  function automatic void hand_preload(int x, int shift, pid_coef_t coef, bit is_exit);
    longint integ_preload = (hand_u <<< 16) - hand_p(coef, shift, x);
    if (is_exit) hand_offset = integ_preload - (hand_integ - hand_offset);
    hand_integ = integ_preload;
    hand_deriv = 0;
    foreach (hand_history[k]) hand_history[k] = x;
    hand_shift_prev = shift;
  endfunction

  // Held update, u = (I - O + max(P, 0)) >>> 16 within the limits
  function automatic void hand_held(int x, int shift, pid_coef_t coef);
    longint p;

    p = hand_p(coef, shift, x);
    hand_u = sat((hand_integ - hand_offset + (p > 0 ? p : 0)) >>> 16, 0, 2047);
  endfunction

  // One update, checked against the hand calculation and its gain shift
  task automatic hand_check(update_kind_e kind, int shift, string what);
    drain();
    check_kind(kind, what);
    if (outputs[$] != hand_u) begin
      fail($sformatf("%s: u %0d, %0d expected by hand with g = %0d", what, outputs[$], hand_u,
                     shift));
    end
    if (shifts[$] != shift) fail($sformatf("%s: g %0d, expected %0d", what, shifts[$], shift));
    if (model.integ != hand_integ || model.offset != hand_offset) begin
      fail($sformatf("%s: model I %0d O %0d, %0d and %0d by hand", what, model.integ,
                     model.offset, hand_integ, hand_offset));
    end
  endtask

  task automatic hand_send(int x, int shift, pid_coef_t coef, string what);
    send(x);
    hand_normal(x, shift, coef, what);
    hand_check(UPDATE_NORMAL, shift, what);
  endtask

  // One update whose count changes in its entry clock (lead 0) or lead clocks before it
  task automatic send_with_count(int x, int count, int lead);
    @(negedge clk);
    active_count = phase_count_t'(count);
    if (lead > 0) clocks(lead);
    x_valid = 1'b1;
    x_data  = dec_t'(x);
    @(negedge clk);
    x_valid = 1'b0;
    clocks(UpdateClocks - 2 - lead);
  endtask

  // Holds at x_hold, then exits at x_exit, and gives back the offset in duty LSB
  task automatic hand_hold_exit(int x_hold, int x_exit, int shift, pid_coef_t coef,
                                string what);
    hold = 1'b1;
    send(x_hold);
    hand_held(x_hold, shift, coef);
    hand_check(UPDATE_HELD, shift, {what, ", held update"});
    hold = 1'b0;
    send(x_exit);
    hand_preload(x_exit, shift, coef, 1'b1);
    hand_check(UPDATE_EXIT, shift, {what, ", exit"});
    if (hand_offset > -(longint'(8) <<< 16) && hand_offset < (longint'(8) <<< 16)) begin
      fail($sformatf("%s: offset %0d too small to tell a whole take-out apart", what,
                     hand_offset >>> 16));
    end
  endtask

  // Gain shift changes worked by hand: rise and fall of the count alone with I kept, a rise in
  // and just before the entry clock, the offset taken out whole, a bank swap on the same update
  // and the previous count of 8 after reset
  task automatic test_gain_change();
    longint u_before;
    longint integ_before;
    tb_coef = {OtherCoef, PidCoefDefault};
    tb_bank = 1'b0;

    // One phase, g = 3
    active_count = 4'd1;
    pulse_cycle_start();
    start_at_820();
    hand_start(820, 3);
    repeat (3) hand_send(40, 3, PidCoefDefault, "one phase");

    // Rise to eight in the middle of a cycle, g = 0 from the next clock on
    @(negedge clk);
    active_count = 4'd8;
    u_before = hand_u;
    integ_before = hand_integ;
    hand_send(40, 0, PidCoefDefault, "rise from one phase to eight");
    if (hand_integ != integ_before + ((PidCoefDefault.ki * 40 + 2) >>> 2)) begin
      fail("rise from one phase to eight: I not kept");
    end
    $display("rise 1 to 8: u %0d to %0d, I kept at %0d", u_before, hand_u, hand_integ >>> 16);
    repeat (2) hand_send(40, 0, PidCoefDefault, "eight phases");

    // Fall to one waits for the cycle start, also one in the entry clock
    @(negedge clk);
    active_count = 4'd1;
    hand_send(-10, 0, PidCoefDefault, "fall to one phase, before the cycle start");
    send_with_start(-10, 0);
    hand_normal(-10, 0, PidCoefDefault, "fall, cycle start in the entry clock");
    hand_check(UPDATE_NORMAL, 0, "fall, cycle start in the entry clock");
    u_before = hand_u;
    hand_send(-10, 3, PidCoefDefault, "fall to one phase, after the cycle start");
    $display("fall 8 to 1: u %0d to %0d", u_before, hand_u);
    repeat (3) hand_send(-10, 3, PidCoefDefault, "one phase again");

    // Rise in the entry clock is seen by the next update only, one a clock earlier at once
    send_with_count(25, 2, 0);
    hand_normal(25, 3, PidCoefDefault, "rise to two in the entry clock");
    hand_check(UPDATE_NORMAL, 3, "rise to two in the entry clock");
    hand_send(25, 2, PidCoefDefault, "update after the rise to two");
    send_with_count(25, 4, 1);
    hand_normal(25, 1, PidCoefDefault, "rise to four one clock before the entry");
    hand_check(UPDATE_NORMAL, 1, "rise to four one clock before the entry");
    hand_send(25, 1, PidCoefDefault, "four phases");

    // Offset taken out whole at a rise, then nothing left to bleed
    hand_hold_exit(300, 200, 1, PidCoefDefault, "exit at four phases");
    send_with_count(190, 8, 3);
    hand_normal(190, 0, PidCoefDefault, "rise to eight after an exit");
    hand_check(UPDATE_NORMAL, 0, "rise to eight after an exit");
    if (hand_offset != 0) fail("offset left after the gain change");
    hand_send(190, 0, PidCoefDefault, "eight phases after the take-out");

    // And at a fall, after one update that bleeds a quarter
    hand_hold_exit(-300, -200, 0, PidCoefDefault, "exit at eight phases");
    @(negedge clk);
    active_count = 4'd2;
    send_with_start(-190, 5);
    hand_normal(-190, 0, PidCoefDefault, "fall to two, cycle start after the entry");
    hand_check(UPDATE_NORMAL, 0, "fall to two, cycle start after the entry");
    hand_send(-190, 2, PidCoefDefault, "fall to two after an exit");
    if (hand_offset != 0) fail("offset left after the gain change");

    // Bank swap on the update of a count rise, one swap preload under the new g that keeps O,
    // then a quarter bleed
    hand_hold_exit(300, 150, 2, PidCoefDefault, "exit at two phases");
    @(negedge clk);
    active_count = 4'd8;
    tb_bank = 1'b1;
    u_before = hand_u;
    send(30);
    hand_preload(30, 0, OtherCoef, 1'b0);
    hand_check(UPDATE_SWAP, 0, "bank swap with a rise to eight");
    if (outputs[$] != u_before) fail("bank swap with a count change moved u");
    hand_send(30, 0, OtherCoef, "update after the swap");
    hand_send(30, 0, OtherCoef, "second update after the swap");

    // After reset the previous count is 8, so a count held low through reset is no rise
    // and waits for the cycle start, while a rise in the first clocks after reset is taken
    tb_bank = 1'b0;
    tb_coef = {PidCoefDefault, PidCoefDefault};
    active_count = 4'd3;
    apply_reset();
    start_at_820();
    hand_start(820, 0);
    hand_send(40, 0, PidCoefDefault, "three phases through reset");
    pulse_cycle_start();
    hand_send(40, 1, PidCoefDefault, "three phases after the cycle start");
    active_count = 4'd1;
    apply_reset();
    @(negedge clk);
    active_count = 4'd3;
    start_at_820();
    hand_start(820, 1);
    hand_send(40, 1, PidCoefDefault, "rise to three after reset");
  endtask

  task automatic test_limit_write(bit in_release);
    if (!in_release) begin
      limit_write_case(1'b1, 700, 80, -16);
      limit_write_case(1'b0, 1000, 80, 100);
      limit_write_case(1'b1, 780, 300, -40);
      limit_write_case(1'b0, 960, 300, 360);
    end else begin
      limit_write_case(1'b0, 950, -80, 16);
      limit_write_case(1'b1, 700, -80, -100);
      limit_write_case(1'b0, 860, -300, 40);
      limit_write_case(1'b1, 700, -300, -360);
    end
  endtask

  // offset is the request clock minus the cycle-start clock
  task automatic expect_toggle(int offset, string what);
    bit bank_then = active_bank;
    if (offset < 0) begin
      swap_req = 1'b1;
      @(negedge clk);
      swap_req = 1'b0;
      clocks(-offset - 1);
    end else begin
      swap_req = offset == 0;
      pulse_cycle_start();
      swap_req = 1'b0;
      if (offset > 0) begin
        clocks(offset - 1);
        swap_req = 1'b1;
        @(negedge clk);
        swap_req = 1'b0;
      end
      if (active_bank != bank_then)
        fail($sformatf("%s: taken at the cycle start of the request", what));
      clocks(3);
    end
    if (active_bank != bank_then) fail($sformatf("%s: bank toggled early", what));
    pulse_cycle_start();
    if (active_bank == bank_then) fail($sformatf("%s: bank did not toggle", what));
    clocks(5);
    pulse_cycle_start();
    if (active_bank == bank_then) fail($sformatf("%s: bank toggled twice", what));
  endtask

  task automatic test_bank_swap();
    expect_toggle(-1, "request one clock before");
    expect_toggle(-5, "request five clocks before");
    expect_toggle(0, "request on the cycle start");
    expect_toggle(1, "request one clock after");

    // Merged requests
    begin
      bit bank_then = active_bank;
      for (int k = 0; k < 4; k++) begin
        swap_req = 1'b1;
        @(negedge clk);
        swap_req = 1'b0;
        clocks(2);
      end
      pulse_cycle_start();
      clocks(5);
      pulse_cycle_start();
      clocks(2);
      if (active_bank == bank_then) fail("merged requests: no toggle");
    end

    // Request on the cycle start that takes a pending one gives a second swap
    begin
      bit bank_then = active_bank;
      swap_req = 1'b1;
      @(negedge clk);
      swap_req = 1'b0;
      clocks(2);
      swap_req = 1'b1;
      cycle_start = 1'b1;
      @(negedge clk);
      swap_req = 1'b0;
      cycle_start = 1'b0;
      if (active_bank == bank_then) fail("first swap missing");
      clocks(4);
      pulse_cycle_start();
      @(negedge clk);
      if (active_bank != bank_then) fail("second swap missing");
    end

    // Random traffic against the model
    for (int k = 0; k < 20000; k++) begin
      @(negedge clk);
      cycle_start = rand_below(16) == 0;
      swap_req = rand_below(12) == 0;
    end
    cycle_start = 1'b0;
    swap_req = 1'b0;
    clocks(4);
  endtask

  task automatic write(bit bank, coef_sel_e sel, coef_t data);
    wr_valid = 1'b1;
    wr.bank  = bank;
    wr.sel   = sel;
    wr.data  = data;
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic test_bank_write();
    bit active;
    // Refused to the active bank, accepted to the other
    for (int k = 0; k < 8; k++) begin
      active = active_bank;
      write(active, coef_sel_e'(k % 4), coef_t'($urandom));
      if (!wr_refused || wr_done) fail("write to the active bank not refused");
      write(!active, coef_sel_e'(k % 4), coef_t'($urandom));
      if (!wr_done || wr_refused) fail("write to the inactive bank not accepted");
      expect_toggle(-1, "swap between writes");
    end

    // Writes meeting a swap
    for (int k = 0; k < 8; k++) begin
      active   = active_bank;
      swap_req = 1'b1;
      @(negedge clk);
      swap_req = 1'b0;
      cycle_start = 1'b1;
      write(k % 2 ? active : !active, COEF_KD, coef_t'($urandom));
      cycle_start = 1'b0;
      if ((k % 2 == 1) != wr_refused) fail("write in the swap clock judged against the new bank");
      write(active, COEF_KP, coef_t'($urandom));
      if (!wr_done) fail("write to the bank made inactive by the swap refused");
      write(!active, COEF_KP, coef_t'($urandom));
      if (!wr_refused) fail("write to the new active bank accepted");
    end

    // Random traffic against the model
    for (int k = 0; k < 20000; k++) begin
      @(negedge clk);
      cycle_start = rand_below(16) == 0;
      swap_req = rand_below(12) == 0;
      wr_valid = rand_below(3) == 0;
      wr.bank = rand_below(2);
      wr.sel = coef_sel_e'(rand_below(4));
      wr.data = coef_t'($urandom);
    end
    cycle_start = 1'b0;
    swap_req = 1'b0;
    wr_valid = 1'b0;
    clocks(4);
  endtask

  // Banks feeding the compensator, swapped at cycle starts
  task automatic test_bank_link();
    run = 1'b1;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    link_bank = 1'b1;
    for (int k = 0; k < 400; k++) begin
      @(negedge clk);
      if (rand_below(3) == 0) begin
        wr_valid = 1'b1;
        wr.bank  = rand_below(2);
        wr.sel   = coef_sel_e'(rand_below(4));
        wr.data  = coef_t'(rand_below(8192));
      end
      swap_req = rand_below(6) == 0;
      cycle_start = rand_below(2) == 0;
      @(negedge clk);
      wr_valid = 1'b0;
      swap_req = 1'b0;
      cycle_start = 1'b0;
      send(rand_range(-400, 400), rand_range(16, 64));
    end
    drain();
    link_bank = 1'b0;
  endtask

  // Reset in mid-traffic, then an access in the first clock after it
  task automatic test_reset();
    tb_coef[0] = PidCoefDefault;
    cfg = CfgDefault.comp;
    cfg.u_max = 13'd8191;
    vref = 11'd1280;
    run = 1'b1;
    for (int trial = 0; trial < 12; trial++) begin
      link_bank = trial % 2;
      settle_random(10, 300);
      @(negedge clk);
      x_valid  = 1'b1;
      x_data   = dec_t'(rand_range(-1024, 1023));
      swap_req = 1'b1;
      wr_valid = 1'b1;
      wr.bank  = !active_bank;
      wr.sel   = COEF_KI;
      wr.data  = 16'd1;
      @(negedge clk);
      x_valid  = 1'b0;
      swap_req = 1'b0;
      wr_valid = 1'b0;
      clocks(rand_range(0, 11));
      rst_n = 1'b0;
      clocks(rand_range(1, 4));
      rst_n = 1'b1;
      if (duty_valid || active_bank || wr_done || wr_refused) fail("state survived reset");
      if (bank_coef != {PidCoefDefault, PidCoefDefault}) fail("banks not back to default");
      // First clock after reset
      x_valid  = 1'b1;
      x_data   = dec_t'(rand_range(-1024, 1023));
      wr_valid = 1'b1;
      wr.bank  = 1'b1;
      wr.sel   = COEF_KP;
      wr.data  = 16'd4096;
      @(negedge clk);
      x_valid  = 1'b0;
      wr_valid = 1'b0;
      if (!wr_done) fail("write in the first clock after reset not accepted");
      clocks(UpdateClocks);
      drain();
      check_kind(UPDATE_START, "first update after reset");
    end
    link_bank = 1'b0;
  endtask

  // Target 1: frequency response by sine injection
  function automatic void design_response(real omega, output real re, output real im);
    /*verilator no_inline_task*/
    real c = $cos(omega);
    real s = $sin(omega);
    real re_i, im_i, re_d, im_d, den_re, den_im, num_re, num_im, mag;
    // Ki / (1 - z^-1)
    den_re = 1.0 - c;
    den_im = s;
    mag = den_re * den_re + den_im * den_im;
    re_i = DesignKi * den_re / mag;
    im_i = -DesignKi * den_im / mag;
    // Kd (1 - z^-1) / (1 - Kf z^-1)
    num_re = 1.0 - c;
    num_im = s;
    den_re = 1.0 - DesignKf * c;
    den_im = DesignKf * s;
    mag = den_re * den_re + den_im * den_im;
    re_d = DesignKd * (num_re * den_re + num_im * den_im) / mag;
    im_d = DesignKd * (num_im * den_re - num_re * den_im) / mag;
    re = DesignKp + re_i + re_d;
    im = im_i + im_d;
  endfunction

  // Sine switched on over a ramp, so the derivative never sees a full-size first step
  function automatic real envelope(int n, int ramp);
    /*verilator no_inline_task*/
    return n < ramp ? real'(n) / ramp : 1.0;
  endfunction

  function automatic real magnitude(real value);
    /*verilator no_inline_task*/
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real deriv_gain(real omega);
    /*verilator no_inline_task*/
    real c = $cos(omega);
    real s = $sin(omega);
    return DesignKd * $sqrt(
        (1.0 - c) ** 2 + s ** 2
    ) / $sqrt(
        (1.0 - DesignKf * c) ** 2 + (DesignKf * s) ** 2
    );
  endfunction

  task automatic test_freq_response();
    real nominal[$];
    int file;
    real worst_gain = 0.0;
    real worst_phase = 0.0;
    int misses = 0;

    for (int k = 0; k <= 13; k++) nominal.push_back(1.0e3 * (10.0 ** (k / 4.0)));
    nominal.push_back(3.0e6);

    file = $fopen({out_dir, "/freq_response.txt"}, "w");
    $display("  freq_Hz   ampl_LSB  design_dB  design_deg  gain_err_dB  phase_err_deg");
    $fdisplay(file, "# freq_Hz ampl_LSB gain_dB phase_deg");

    tb_coef[0] = PidCoefDefault;
    tb_bank = 1'b0;
    cfg.kff = 16'hFFFF;
    vref = 11'd2047;

    foreach (nominal[index]) begin
      int  cycles;
      int  window;
      int  settle = 200;
      int  ramp = 100;
      real freq;
      real omega;
      real design_re, design_im, design_mag;
      real amplitude;
      int x_seq[$];
      real sum_x_cos = 0.0, sum_x_sin = 0.0, sum_u_cos = 0.0, sum_u_sin = 0.0;
      real x_re, x_im, u_re, u_im, h_re, h_im, ratio_re, ratio_im;
      real gain_err, phase_err;
      int first;
      bit nyquist;

      // Whole periods in the fit window
      cycles = int'($ceil(2048.0 * nominal[index] / UpdateRate));
      window = int'(cycles * UpdateRate / nominal[index]);
      nyquist = 2 * cycles == window;
      freq = cycles * UpdateRate / window;
      omega = 2.0 * Pi * cycles / window;
      design_response(omega, design_re, design_im);
      design_mag = $sqrt(design_re ** 2 + design_im ** 2);

      // Mean error amplitude in ADC LSB, keeping u, D and x inside their ranges
      amplitude  = 250.0;
      if (2500.0 / design_mag < amplitude) amplitude = 2500.0 / design_mag;
      if (1800.0 / deriv_gain(omega) < amplitude) amplitude = 1800.0 / deriv_gain(omega);

      // Start preload at mid-range, then full-range limits
      cfg.u_min = 13'd4096;
      cfg.u_max = 13'd4096;
      run = 1'b0;
      send(0);
      run = 1'b1;
      drain();
      first = outputs.size();
      for (int n = 0; n < settle + window; n++) begin
        x_seq.push_back(int'($floor(4.0 * amplitude * envelope(n, ramp) * $cos(omega * n) + 0.5)));
        send(x_seq[n]);
        if (n == 0) begin
          cfg.u_min = 13'd0;
          cfg.u_max = 13'd8191;
        end
      end
      drain();

      for (int n = settle; n < settle + window; n++) begin
        real c = $cos(omega * n);
        real s = $sin(omega * n);
        longint u = outputs[first+n];
        if (u <= 0 || u >= 8191) fail($sformatf("output saturated at %0.0f Hz", freq));
        sum_x_cos += x_seq[n] * c;
        sum_x_sin += x_seq[n] * s;
        sum_u_cos += u * c;
        sum_u_sin += u * s;
      end
      if (nyquist) begin
        x_re = sum_x_cos / window;
        u_re = sum_u_cos / window;
        x_im = 0.0;
        u_im = 0.0;
      end else begin
        x_re = 2.0 * sum_x_cos / window;
        x_im = -2.0 * sum_x_sin / window;
        u_re = 2.0 * sum_u_cos / window;
        u_im = -2.0 * sum_u_sin / window;
      end

      // Measured H = 4 U / X, because x carries two fraction bits
      h_re = 4.0 * (u_re * x_re + u_im * x_im) / (x_re ** 2 + x_im ** 2);
      h_im = 4.0 * (u_im * x_re - u_re * x_im) / (x_re ** 2 + x_im ** 2);
      ratio_re = (h_re * design_re + h_im * design_im) / design_mag ** 2;
      ratio_im = (h_im * design_re - h_re * design_im) / design_mag ** 2;
      gain_err = 10.0 * $log10(ratio_re ** 2 + ratio_im ** 2);
      phase_err = $atan2(ratio_im, ratio_re) * 180.0 / Pi;

      $display("%9.0f %9.1f %10.3f %11.3f %12.4f %14.4f", freq, amplitude, 20.0 * $log10
               (design_mag), $atan2(design_im, design_re) * 180.0 / Pi, gain_err, phase_err);
      $fdisplay(file, "%0.6f %0.2f %0.6f %0.6f", freq, amplitude, 10.0 * $log10
                (h_re ** 2 + h_im ** 2), $atan2(h_im, h_re) * 180.0 / Pi);
      if (magnitude(gain_err) > magnitude(worst_gain)) worst_gain = gain_err;
      if (magnitude(phase_err) > magnitude(worst_phase)) worst_phase = phase_err;
      if (magnitude(gain_err) > 0.1 || magnitude(phase_err) > 1.0) misses++;
    end
    $fclose(file);
    if (deriv_peak >= DerivMax) fail("derivative saturated during the sweep");
    $display("derivative peak %0d of %0d", deriv_peak, DerivMax);
    $display("worst gain error %0.4f dB, worst phase error %0.4f deg, %0d points missed",
             worst_gain, worst_phase, misses);
    if (misses > 0) fail($sformatf("%0d frequency points outside 0.1 dB and 1 deg", misses));
  endtask

  // Reset values of the settings, for the design check in comp_design.py
  task automatic test_default_design();
    int file;

    if (bank_coef != {PidCoefDefault, PidCoefDefault}) fail("banks do not reset to PidCoefDefault");
    file = $fopen({out_dir, "/default_design.txt"}, "w");
    if (file == 0) begin
      fail({"cannot write ", out_dir, "/default_design.txt"});
      return;
    end
    $fdisplay(file, "kp %0d", PidCoefDefault.kp);
    $fdisplay(file, "ki %0d", PidCoefDefault.ki);
    $fdisplay(file, "kd %0d", PidCoefDefault.kd);
    $fdisplay(file, "kf %0d", PidCoefDefault.kf);
    $fdisplay(file, "u_min %0d", CfgDefault.comp.u_min);
    $fdisplay(file, "u_max %0d", CfgDefault.comp.u_max);
    $fdisplay(file, "kff %0d", CfgDefault.comp.kff);
    for (int count = 1; count <= 8; count++) begin
      $fdisplay(file, "shift%0d %0d", count, comp_gain_shift(phase_count_t'(count)));
      $fdisplay(file, "span%0d %0d", count,
                bvr_comp_pkg::derivative_span_sel(comp_gain_shift(phase_count_t'(count))) + 1);
      $fdisplay(file, "kdshift%0d %0d", count,
                bvr_comp_pkg::derivative_shift(comp_gain_shift(phase_count_t'(count))));
    end
    $fclose(file);
  endtask

  initial begin
    read_test_args("random", 1);
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    watchdog_clocks = test_name == "freq_response" ? 6_000_000 : 2_000_000;
    void'($urandom(seed));

    tb_coef = {PidCoefDefault, PidCoefDefault};
    cfg = CfgDefault.comp;
    model_reset();
    clocks(4);
    rst_n = 1'b1;
    clocks(2);

    case (test_name)
      "random", "random_seed2": test_random(60, 120);
      "limits": test_limits(3000);
      "saturation": test_saturation();
      "integ_extreme": test_integ_extreme();
      "start_preload": test_start();
      "exit_held": test_exit_held();
      "exit_between": test_exit_between();
      "exit_spacing": test_exit_spacing();
      "hold_negative": test_hold_negative();
      "swap_preload": test_swap();
      "swap_exit": test_swap_exit();
      "swap_handback": test_swap_handback();
      "deriv_pending": test_deriv_pending();
      "limit_change_exit": test_limit_change_exit();
      "bank_swap": test_bank_swap();
      "bank_write": test_bank_write();
      "bank_link": test_bank_link();
      "reset": test_reset();
      "handback_bleed": test_handback_bleed();
      "freq_response": test_freq_response();
      "default_design": test_default_design();
      "count_change": test_count_change();
      "limit_write_step": test_limit_write(1'b0);
      "limit_write_release": test_limit_write(1'b1);
      "short_step": test_short_step();
      "derivative_span": test_derivative_span();
      "hold_count_edge": test_hold_count_edge();
      "gain_change": test_gain_change();
      default: fail({"unknown test ", test_name});
    endcase
    drain();

    $display("%0d updates checked, %0d preload steps checked, %0d left out after a limit change",
             checks, preload_checks, preload_skips);
    $display("%0d bank clocks checked", bank_checks);
    if (checks == 0 && bank_checks == 0) fail("nothing checked");
    finish_test();
  end

endmodule
