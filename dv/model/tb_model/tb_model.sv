// Self-check of the reference model and scoreboard against hand-computed cases
module tb_model;

  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int WatchdogClocks = 200_000;

  int    inject_arg;
  longint cycles = 0;

  // Raw-sample consumer that records what it is given
  class recording_sink extends raw_sample_sink;
    raw_sample_t samples[$];
    int resets;

    function new();
      resets = 0;
    endfunction

    virtual function void reset();
      resets++;
      samples.delete();
    endfunction

    virtual function void raw_sample(raw_sample_t sample);
      samples.push_back(sample);
    endfunction
  endclass

  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  // Front end
  function automatic void front_end_tick(front_end_model model, bit valid, int code,
                                         output bit accepted, output bit dec_done,
                                         output int dec_value);
    accepted = model.tick(valid, code, 0, dec_done, dec_value);
  endfunction

  task automatic test_front_end();
    front_end_model model;
    recording_sink  sink;
    int             strobe_code  [longint];
    longint         accept_clocks[$];
    int             dec_values   [$];
    longint         dec_clocks   [$];
    bit             accepted;
    bit             dec_done;
    int             dec_value;
    longint         last_accept;

    model = new();
    sink  = new();
    model.add_sink(sink);
    model.reset();
    expect_equal("sink resets", sink.resets, 1);

    // Spacing against the last accepted strobe, not the last strobe
    strobe_code[5]   = -256;
    strobe_code[20]  = 99;
    strobe_code[21]  = 255;
    strobe_code[36]  = 1;
    strobe_code[37]  = -1;
    strobe_code[53]  = 3;
    strobe_code[69]  = 255;
    strobe_code[85]  = 255;
    strobe_code[101] = 255;
    strobe_code[117] = 255;
    strobe_code[133] = -256;
    strobe_code[149] = -256;
    strobe_code[165] = -256;
    strobe_code[181] = -256;
    strobe_code[197] = 17;

    for (longint clock = 0; clock < 300; clock++) begin
      bit valid;
      int code;

      valid = strobe_code.exists(clock);
      code  = valid ? strobe_code[clock] : 0;
      front_end_tick(model, valid, code, accepted, dec_done, dec_value);
      if (accepted) accept_clocks.push_back(clock);
      if (dec_done) begin
        dec_values.push_back(dec_value);
        dec_clocks.push_back(clock);
      end

      // Lost from the 64th clock after the last accepted strobe
      if (accept_clocks.size() != 0) begin
        last_accept = accept_clocks[$];
        if (model.adc_lost() != (clock - last_accept >= 64)) begin
          fail($sformatf(
               "adc lost at clock %0d, last accepted %0d: seen %0d",
               clock,
               last_accept,
               model.adc_lost()
               ));
        end
      end else if (model.adc_lost()) begin
        fail($sformatf("adc lost before the first strobe, clock %0d", clock));
      end
    end

    expect_equal("accepted strobes", accept_clocks.size(), 13);
    expect_equal("dropped strobes", model.drop_count, 2);
    expect_equal("spacing errors", model.spacing_errors, 2);
    if (accept_clocks.size() == 13) begin
      expect_equal("second accepted clock", accept_clocks[1], 21);
      expect_equal("third accepted clock", accept_clocks[2], 37);
    end
    expect_equal("sink samples", sink.samples.size(), 13);
    if (sink.samples.size() == 13) begin
      expect_equal("sink index", sink.samples[12].index, 13);
      expect_equal("sink code", sink.samples[1].code, 255);
      expect_equal("sink clock", sink.samples[12].clock, 197);
    end

    // -256 + 255 - 1 + 3, then the two full-scale groups
    expect_equal("decimated samples", dec_values.size(), 3);
    if (dec_values.size() == 3) begin
      expect_equal("group 1", dec_values[0], 1);
      expect_equal("group 1 clock", dec_clocks[0], 53);
      expect_equal("group 2", dec_values[1], 1020);
      expect_equal("group 3", dec_values[2], -1024);
      expect_equal("group 3 clock", dec_clocks[2], 181);
    end

    // Reset restarts the groups and accepts the first strobe at once
    model.reset();
    expect_equal("sink resets after reset", sink.resets, 2);
    for (int clock = 0; clock < 320; clock++) begin
      front_end_tick(model, 1'b1, 2, accepted, dec_done, dec_value);
      if (clock == 0 && !accepted) fail("first strobe after reset dropped");
      if (dec_done && dec_value != 8) fail($sformatf("group sum %0d, expected 8", dec_value));
    end
    expect_equal("accepted with a strobe every clock", model.raw_count, 20);
    expect_equal("dropped with a strobe every clock", model.drop_count, 300);
    expect_equal("spacing error count saturates", model.spacing_errors, 255);
    expect_equal("groups with a strobe every clock", model.dec_count, 5);

    // A strobe in the reset clock range never counts as the previous one
    model.reset();
    front_end_tick(model, 1'b0, 0, accepted, dec_done, dec_value);
    expect_equal("lost watch idle after reset", model.adc_lost(), 0);
  endtask

  // Compensator
  function automatic void step(compensator_model model, string label, int x, bit run, bit hold,
                               bit hold_seen, bit bank, int vref, update_kind_e kind, longint u,
                               longint integ);
    update_in_t  in;
    update_out_t out;

    in.x = x;
    in.run = run;
    in.hold = hold;
    in.hold_seen = hold_seen;
    in.bank = bank;
    in.vref = vref;
    out = model.update(in);
    if (out.kind != kind) begin
      fail($sformatf("%s: kind %s, expected %s", label, kind_name(out.kind), kind_name(kind)));
    end
    expect_equal({label, " u"}, out.u, u);
    expect_equal({label, " I"}, out.i, integ);
  endfunction

  // Expected values below were worked out by hand for this coefficient set,
  // so the cases do not follow changes of the shipped default design.
  localparam pid_coef_t HandCoef = '{kp: 16'd6144, ki: 16'd1638, kd: 16'd7680, kf: 16'd32768};

  function automatic compensator_model hand_model();
    compensator_model model;

    model = new();
    model.bank_coef[0] = HandCoef;
    model.bank_coef[1] = HandCoef;
    return model;
  endfunction

  function automatic void check_deriv(compensator_model model, string label, longint deriv);
    expect_equal({label, " D"}, model.deriv_prev, deriv);
  endfunction

  task automatic test_update_kinds();
    compensator_model model;

    model = new();
    if (model.bank_coef[0] != PidCoefDefault || model.bank_coef[1] != PidCoefDefault) begin
      fail("banks do not start at the default design");
    end
    if (model.cfg != CfgDefault.comp) fail("limits do not start at their reset values");

    model = hand_model();
    model.bank_coef[1] = '{kp: 16'd12288, ki: 16'd3276, kd: 16'd3840, kf: 16'd49152};

    // Start preload: 1280 * 27962 / 2^16 = 546.13
    step(model, "start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);

    // P = 1.5 LSB, dI = 1638, D = 30 LSB
    step(model, "normal 1", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 577, 35784294);
    check_deriv(model, "normal 1", 480);
    step(model, "normal 2", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 562, 35785932);
    check_deriv(model, "normal 2", 240);

    // S = 460.5 LSB floors to 460
    step(model, "normal 3", -8, 1, 0, 0, 0, 0, UPDATE_NORMAL, 460, 35782656);
    check_deriv(model, "normal 3", -1320);

    // Held updates keep the integrator value of the first one
    step(model, "held 1", -8, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "held 2", 100, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    check_deriv(model, "held 2", -1320);

    step(model, "exit after held", 8, 1, 0, 1, 0, 0, UPDATE_EXIT, 546, 35586048);
    check_deriv(model, "exit after held", 0);
    step(model, "normal 4", 8, 1, 0, 0, 0, 0, UPDATE_NORMAL, 546, 35589324);

    // A hold that fell between two entries hands back at the previous u
    step(model, "exit on hold_seen", 8, 1, 0, 1, 0, 0, UPDATE_EXIT, 546, 35586048);

    // Swap preload with the new bank's P
    step(model, "swap", 8, 1, 0, 0, 1, 0, UPDATE_SWAP, 546, 35389440);
    step(model, "bank 1 normal 1", 12, 1, 0, 0, 1, 0, UPDATE_NORMAL, 564, 35399268);
    check_deriv(model, "bank 1 normal 1", 240);
    step(model, "bank 1 normal 2", 12, 1, 0, 0, 1, 0, UPDATE_NORMAL, 560, 35409096);
    check_deriv(model, "bank 1 normal 2", 180);

    // Stopped wins over hold
    step(model, "stopped", 20, 0, 0, 0, 1, 0, UPDATE_STOPPED, 0, 0);
    step(model, "stopped with hold", 20, 0, 1, 1, 1, 0, UPDATE_STOPPED, 0, 0);
    check_deriv(model, "stopped", 0);

    // Start wins over swap, the swap follows
    step(model, "restart", 0, 1, 0, 0, 1, 1920, UPDATE_START, 819, 53673984);
    step(model, "swap back", 0, 1, 0, 0, 0, 0, UPDATE_SWAP, 819, 53673984);
    step(model, "bank 0 normal", -4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 787, 53672346);

    // Reset clears state but keeps coefficients
    model.reset();
    step(model, "start after reset", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    expect_equal("bank 1 kp after reset", model.bank_coef[1].kp, 12288);

    // A hold on the first update after reset takes the start with it
    model = hand_model();
    step(model, "held first", 0, 1, 1, 1, 0, 1280, UPDATE_HELD, 0, 0);
    step(model, "exit after held first", 0, 1, 0, 0, 0, 1280, UPDATE_EXIT, 0, 0);
    step(model, "normal after held first", 0, 1, 0, 0, 0, 1280, UPDATE_NORMAL, 0, 0);

    model = hand_model();
    step(model, "start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "stop", 0, 0, 0, 0, 0, 1280, UPDATE_STOPPED, 0, 0);
    step(model, "exit before start", 4, 1, 0, 1, 0, 1600, UPDATE_EXIT, 0, -98304);
    step(model, "normal after exit", 4, 1, 0, 0, 0, 1600, UPDATE_NORMAL, 0, -96666);

    // Hold-value clamps
    model = hand_model();
    model.cfg.u_max = 13'd300;
    step(model, "start at u_max", 0, 1, 0, 0, 0, 1280, UPDATE_START, 300, 19660800);
    step(model, "held at u_max", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 300, 19660800);
    step(model, "exit at u_max", 0, 1, 0, 0, 0, 0, UPDATE_EXIT, 300, 19660800);
    model = hand_model();
    model.cfg.u_min = 13'd700;
    step(model, "start at u_min", 0, 1, 0, 0, 0, 1280, UPDATE_START, 700, 45875200);
    step(model, "held at u_min", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 700, 45875200);
    step(model, "exit at u_min", 0, 1, 0, 0, 0, 0, UPDATE_EXIT, 700, 45875200);
  endtask

  task automatic test_saturation();
    compensator_model model;

    // Output at u_max, integration stops while dI pushes further out
    model = hand_model();
    model.cfg.u_max = 13'd600;
    step(model, "start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "high 1", 400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 600, 35782656);
    check_deriv(model, "high 1", 32767);
    step(model, "high 2", 400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 600, 35782656);
    check_deriv(model, "high 2", 16384);
    step(model, "high 3", 400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 600, 35782656);
    step(model, "high 4", 400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 600, 35782656);
    if (!model.sat_high) fail("sat_high not set at u_max");
    step(model, "high to low", -40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 35782656);
    check_deriv(model, "high to low", -32768);
    if (!model.sat_low) fail("sat_low not set below u_min");

    // Output at u_min, same on the low side
    model = hand_model();
    model.cfg.u_min = 13'd100;
    step(model, "start at 0 V", 0, 1, 0, 0, 0, 0, UPDATE_START, 100, 6553600);
    step(model, "low 1", -400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 100, 6553600);
    step(model, "low 2", -400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 100, 6553600);
    step(model, "low 3", -400, 1, 0, 0, 0, 0, UPDATE_NORMAL, 100, 6553600);
    check_deriv(model, "low 3", -8192);
    step(model, "low to high", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 2047, 6553600);
    check_deriv(model, "low to high", 32767);

    // Derivative clamps at both ends with the largest Kd and Kf
    model = hand_model();
    model.bank_coef[0].kd = 16'hffff;
    model.bank_coef[0].kf = 16'hffff;
    step(model, "start at -1024", -1024, 1, 0, 0, 0, 0, UPDATE_START, 0, 25165824);
    step(model, "full-scale rise", 1023, 1, 0, 0, 0, 0, UPDATE_NORMAL, 2047, 25165824);
    check_deriv(model, "full-scale rise", 32767);
    step(model, "full-scale fall", -1024, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 25165824);
    check_deriv(model, "full-scale fall", -32768);
    step(model, "decay", -1024, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 25165824);
    check_deriv(model, "decay", -32767);

    // Saturation helper at the integrator bounds
    expect_equal("sat above", sat(AccMax + 5, AccMin, AccMax), 1073741823);
    expect_equal("sat below", sat(AccMin - 5, AccMin, AccMax), -1073741824);
  endtask

  task automatic test_rounding();
    compensator_model model;

    // Integrator increment (Ki x + 2) >>> 2 with Ki = 1
    model = new();
    model.bank_coef[0] = '{kp: 16'd0, ki: 16'd1, kd: 16'd0, kf: 16'd0};
    step(model, "start", 0, 1, 0, 0, 0, 0, UPDATE_START, 0, 0);
    step(model, "dI x=1", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    step(model, "dI x=2", 2, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 1);
    step(model, "dI x=-2", -2, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 1);
    step(model, "dI x=-3", -3, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    step(model, "dI x=3", 3, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 1);
    step(model, "dI x=-1", -1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 1);
    step(model, "dI x=-4", -4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);

    // Derivative filter halves round up on both signs, so D sticks at +1
    model = new();
    model.bank_coef[0] = '{kp: 16'd0, ki: 16'd0, kd: 16'd256, kf: 16'd32768};
    step(model, "start", 0, 1, 0, 0, 0, 0, UPDATE_START, 0, 0);
    step(model, "D 1", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 1", 4);
    step(model, "D 2", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 2", 2);
    step(model, "D 3", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 3", 1);
    step(model, "D 4", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 4", 1);
    step(model, "D 5", 0, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 5", -3);
    step(model, "D 6", 0, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 6", -1);
    step(model, "D 7", 0, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "D 7", 0);

    // Output floors S, so D = 15/16 LSB gives u = 0 and D = 1 LSB gives u = 1
    model = new();
    model.bank_coef[0] = '{kp: 16'd0, ki: 16'd0, kd: 16'd960, kf: 16'd0};
    step(model, "start", 0, 1, 0, 0, 0, 0, UPDATE_START, 0, 0);
    step(model, "u from D 15", 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "u from D 15", 15);
    model.bank_coef[0].kd = 16'd1024;
    step(model, "u from D 16", 2, 1, 0, 0, 0, 0, UPDATE_NORMAL, 1, 0);
    check_deriv(model, "u from D 16", 16);
  endtask

  // Coefficient banks
  function automatic void bank_tick(coef_bank_model model, bit cycle_start, bit swap_req,
                                    bit wr_valid = 1'b0, bit wr_bank = 1'b0,
                                    coef_sel_e sel = COEF_KP, coef_t data = '0);
    coef_write_t wr;

    wr.bank = wr_bank;
    wr.sel  = sel;
    wr.data = data;
    model.tick(cycle_start, swap_req, wr_valid, wr);
  endfunction

  task automatic test_coef_bank();
    coef_bank_model model;

    model = new();
    expect_equal("active after reset", model.active, 0);
    if (model.bank_coef[0] != PidCoefDefault || model.bank_coef[1] != PidCoefDefault) begin
      fail("banks do not start at the default design");
    end

    // Request, then the next cycle start takes it
    bank_tick(model, 0, 1);
    bank_tick(model, 0, 0);
    expect_equal("no swap before a cycle start", model.active, 0);
    bank_tick(model, 1, 0);
    expect_equal("swap at the cycle start", model.active, 1);
    bank_tick(model, 1, 0);
    expect_equal("one swap per request", model.active, 1);

    // A request on a cycle start waits for the next one
    bank_tick(model, 1, 1);
    expect_equal("request on a cycle start", model.active, 1);
    bank_tick(model, 1, 0);
    expect_equal("taken at the next cycle start", model.active, 0);

    // Requests while one is pending merge
    bank_tick(model, 0, 1);
    bank_tick(model, 0, 1);
    bank_tick(model, 1, 0);
    bank_tick(model, 1, 0);
    expect_equal("merged requests swap once", model.active, 1);

    // A request on the swapping cycle start is kept for the following one
    bank_tick(model, 0, 1);
    bank_tick(model, 1, 1);
    expect_equal("first of two swaps", model.active, 0);
    bank_tick(model, 1, 0);
    expect_equal("second of two swaps", model.active, 1);

    // Writes are judged against the bank active in their own clock
    bank_tick(model, 0, 0, 1, 1, COEF_KI, 16'd77);
    expect_equal("write to the active bank refused", model.refused, 1);
    expect_equal("refused write not done", model.done, 0);
    expect_equal("refused write leaves the bank", model.bank_coef[1].ki, PidCoefDefault.ki);
    bank_tick(model, 0, 1, 1, 0, COEF_KD, 16'd88);
    expect_equal("write to the inactive bank done", model.done, 1);
    expect_equal("written coefficient", model.bank_coef[0].kd, 88);
    bank_tick(model, 1, 0, 1, 1, COEF_KF, 16'd99);
    expect_equal("swap with a write in its clock", model.active, 0);
    expect_equal("write in the swap clock judged on the old bank", model.refused, 1);
    bank_tick(model, 0, 0, 1, 1, COEF_KF, 16'd99);
    expect_equal("write after the swap done", model.done, 1);
    expect_equal("written after the swap", model.bank_coef[1].kf, 99);
    bank_tick(model, 0, 0);
    expect_equal("done lasts one clock", model.done, 0);
  endtask

  // Scoreboard self-check with a behavioural stand-in for the design
  logic                    clk;
  logic                    rst_n;
  logic                    err_valid;
  logic signed [ ErrW-1:0] err_data;
  logic                    raw_valid;
  logic signed [ ErrW-1:0] raw_data;
  logic                    dec_valid;
  logic signed [ DecW-1:0] dec_data;
  logic                    run;
  logic                    hold;
  logic                    bank;
  logic        [VrefW-1:0] vref;
  logic                    duty_valid;
  logic        [DutyW-1:0] duty;

  bit                      standin_active;
  bit                      inject;
  longint                  injected_at;

  bvr_tb_scoreboard u_scoreboard (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .err_valid_i (err_valid),
      .err_data_i  (err_data),
      .raw_valid_i (raw_valid),
      .raw_data_i  (raw_data),
      .dec_valid_i (dec_valid),
      .dec_data_i  (dec_data),
      .x_valid_i   (dec_valid),
      .x_data_i    (dec_data),
      .run_i       (run),
      .hold_i      (hold),
      .bank_i      (bank),
      .vref_i      (vref),
      .duty_valid_i(duty_valid),
      .duty_i      (duty)
  );

  initial clk = 1'b0;
  always #1.302ns clk = !clk;

  `include "bvr_tb_report.svh"

  // A second implementation of the update rules drives the stand-in's duty
  // output. It is kept apart from the model on purpose, so that every duty
  // comparison checks the model's arithmetic as well as the scoreboard.
  class standin_pid;
    pid_coef_t coef       [2];
    comp_cfg_t cfg;
    longint    integral;
    longint    derivative;
    longint    x_last;
    longint    u_last;
    longint    u_held;
    bit        held_last;
    bit        start_due;
    bit        bank_last;

    function new();
      coef[0] = PidCoefDefault;
      coef[1] = PidCoefDefault;
      cfg = CfgDefault.comp;
      clear();
    endfunction

    function void clear();
      integral = 0;
      derivative = 0;
      x_last = 0;
      u_last = 0;
      u_held = 0;
      held_last = 1'b0;
      start_due = 1'b1;
      bank_last = 1'b0;
    endfunction

    function longint limit(longint value, longint low, longint high);
      return value > high ? high : value < low ? low : value;
    endfunction

    function longint update(update_in_t in);
      longint low = longint'(cfg.u_min);
      longint high = longint'(cfg.u_max);
      longint x = longint'(in.x);
      longint kp = longint'(coef[in.bank].kp);
      longint ki = longint'(coef[in.bank].ki);
      longint kd = longint'(coef[in.bank].kd);
      longint kf = longint'(coef[in.bank].kf);
      longint proportional = kp * x * 4;
      longint increment;
      longint next_derivative;
      longint next_integral;
      longint total;
      longint target;
      longint u;

      if (!in.run) begin
        integral = 0;
        derivative = 0;
        x_last = x;
        u = 0;
        held_last = 1'b0;
        start_due = 1'b1;
      end else if (in.hold) begin
        if (!held_last) u_held = limit(floor_div(integral, 65536), low, high);
        u = u_held;
        held_last = 1'b1;
        start_due = 1'b0;
      end else if (held_last || in.hold_seen || start_due || in.bank != bank_last) begin
        if (!held_last && !in.hold_seen && start_due) begin
          target = limit((longint'(in.vref) * longint'(cfg.kff)) / 65536, low, high);
        end else begin
          target = u_last;
        end
        integral = limit(target * 65536 - proportional, -1073741824, 1073741823);
        derivative = 0;
        x_last = x;
        u = limit(floor_div(proportional + integral, 65536), low, high);
        held_last = 1'b0;
        start_due = 1'b0;
      end else begin
        increment = floor_div(ki * x + 2, 4);
        next_derivative = floor_div(kf * derivative + 32768, 65536) +
            floor_div(kd * (x - x_last) + 32, 64);
        next_derivative = limit(next_derivative, -32768, 32767);
        next_integral = limit(integral + increment, -1073741824, 1073741823);
        total = floor_div(proportional + next_integral + next_derivative * 4096, 65536);
        if ((total > high && increment > 0) || (total < low && increment < 0)) begin
          next_integral = integral;
        end
        total = floor_div(proportional + next_integral + next_derivative * 4096, 65536);
        u = limit(total, low, high);
        integral = next_integral;
        derivative = next_derivative;
        x_last = x;
      end

      u_last = u;
      bank_last = in.bank;
      return u;
    endfunction

    function longint floor_div(longint value, longint divisor);
      longint quotient = value / divisor;
      return (value % divisor != 0 && value < 0) ? quotient - 1 : quotient;
    endfunction
  endclass

  // Stand-in front end and compensator pipeline
  logic       standin_rst_meta;
  logic       standin_rst_n;
  int         standin_last;
  bit         standin_watching;
  int         standin_fill;
  int         standin_sum;
  bit         standin_dec_pending;
  int         standin_dec_value;
  bit         pipe_valid          [CompLatency];
  longint     pipe_u              [CompLatency];
  bit         standin_hold_seen;
  standin_pid standin_comp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      standin_rst_meta <= 1'b0;
      standin_rst_n <= 1'b0;
    end else begin
      standin_rst_meta <= 1'b1;
      standin_rst_n <= standin_rst_meta;
    end
  end

  always @(posedge clk or negedge standin_rst_n) begin
    if (!standin_rst_n) begin
      raw_valid <= 1'b0;
      raw_data <= '0;
      dec_valid <= 1'b0;
      dec_data <= '0;
      duty_valid <= 1'b0;
      duty <= '0;
      standin_last = 0;
      standin_watching = 1'b0;
      standin_fill = 0;
      standin_sum = 0;
      standin_dec_pending = 1'b0;
      standin_hold_seen = 1'b0;
      foreach (pipe_valid[k]) pipe_valid[k] = 1'b0;
      if (standin_comp != null) standin_comp.clear();
    end else if (standin_active) begin
      update_in_t in;

      // Compensator entry and fixed latency
      if (hold) standin_hold_seen = 1'b1;
      for (int k = CompLatency - 1; k > 0; k--) begin
        pipe_valid[k] = pipe_valid[k-1];
        pipe_u[k] = pipe_u[k-1];
      end
      pipe_valid[0] = 1'b0;
      duty_valid <= pipe_valid[CompLatency-1];
      duty <= DutyW'(pipe_u[CompLatency-1]);
      if (dec_valid) begin
        in = '{
            x: int'(dec_data),
            run: run,
            hold: hold,
            hold_seen: standin_hold_seen,
            bank: bank,
            vref: int'(vref)
        };
        pipe_valid[0] = 1'b1;
        pipe_u[0] = standin_comp.update(in);
        standin_hold_seen = 1'b0;
      end

      // Decimation of the previous raw sample
      dec_valid <= standin_dec_pending;
      dec_data  <= DecW'(standin_dec_value);
      standin_dec_pending = 1'b0;

      // Spacing check
      standin_last++;
      raw_valid <= 1'b0;
      if (err_valid && (!standin_watching || standin_last >= 16)) begin
        standin_watching = 1'b1;
        standin_last = 0;
        raw_valid <= 1'b1;
        raw_data  <= err_data;
        standin_sum += int'(err_data);
        standin_fill++;
        if (standin_fill == 4) begin
          standin_dec_pending = 1'b1;
          standin_dec_value = standin_sum;
          standin_fill = 0;
          standin_sum = 0;
        end
      end

      // Fault injection for the negative test
      if (inject && injected_at == 0 && cycles > 3000 && pipe_valid[CompLatency-1]) begin
        duty <= DutyW'(pipe_u[CompLatency-1] + 1);
        injected_at = cycles;
      end
    end
  end

  // ADC strobes with short gaps now and then, and slow control inputs
  always @(posedge clk) begin
    cycles <= cycles + 1;
  end

  task automatic drive_traffic(longint clocks);
    int gap;

    gap = 0;
    for (longint k = 0; k < clocks; k++) begin
      @(posedge clk);
      gap++;
      err_valid <= 1'b0;
      if (gap >= 16 || ($urandom_range(0, 199) == 0)) begin
        err_valid <= 1'b1;
        err_data  <= ErrW'($signed($urandom_range(0, 511)) - 256);
        gap = 0;
      end
      if ($urandom_range(0, 999) == 0) run <= !run;
      if ($urandom_range(0, 299) == 0) hold <= !hold;
      if ($urandom_range(0, 799) == 0) bank <= !bank;
      if ($urandom_range(0, 99) == 0) vref <= VrefW'($urandom_range(0, 1920));
    end
    err_valid <= 1'b0;
  endtask

  task automatic test_scoreboard();
    bit ok;

    standin_comp = new();
    err_valid = 1'b0;
    err_data = '0;
    run = 1'b1;
    hold = 1'b0;
    bank = 1'b0;
    vref = VrefW'(1280);
    standin_active = 1'b1;

    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Bank 1 gets coefficients of its own, so a swap changes P
    standin_comp.coef[1] = HandCoef;
    u_scoreboard.comp.bank_coef[1] = HandCoef;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A strobe in the first clock out of reset must be accepted
    repeat (2) @(posedge clk);
    err_valid <= 1'b1;
    err_data  <= ErrW'(-7);
    drive_traffic(6000);

    // Reset in mid-traffic
    #0.5ns rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    drive_traffic(4000);
    repeat (20) @(posedge clk);

    u_scoreboard.report(ok);
    if (inject) begin
      if (injected_at == 0) fail("no fault was injected");
      else if (ok) fail("scoreboard missed the injected duty error");
      else if (u_scoreboard.mismatches != 1) begin
        fail($sformatf("one injected error gave %0d mismatches", u_scoreboard.mismatches));
      end
    end else begin
      if (!ok) fail("scoreboard reported mismatches on a correct stand-in");
      if (u_scoreboard.raw_compared < 500 || u_scoreboard.duty_compared < 100) begin
        fail($sformatf(
             "too few comparisons (raw %0d, duty %0d)",
             u_scoreboard.raw_compared,
             u_scoreboard.duty_compared
             ));
      end
      if (u_scoreboard.dropped_total == 0) fail("no strobe was dropped");
    end
  endtask

  initial begin
    standin_active = 1'b0;
    injected_at = 0;
    rst_n = 1'b1;
    watchdog_clocks = WatchdogClocks;
    read_test_args("update_kinds", 1);
    if (!$value$plusargs("INJECT=%d", inject_arg)) inject_arg = 0;
    inject = inject_arg != 0;
    void'($urandom(seed));

    case (test_name)
      "front_end":    test_front_end();
      "update_kinds": test_update_kinds();
      "saturation":   test_saturation();
      "rounding":     test_rounding();
      "coef_bank":    test_coef_bank();
      "scoreboard":   test_scoreboard();
      default:        fail({"unknown test ", test_name});
    endcase

    finish_test();
  end

endmodule
