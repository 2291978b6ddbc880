// Self-check of the reference model and scoreboard against hand-computed cases
module tb_model;

  import bvr_pkg::*;
  import bvr_ref_model_pkg::*;
  import bvr_reg_model_pkg::*;

  localparam bit StopAtFirstFailure = 1'b0;
  localparam int WatchdogClocks = 200_000;
  localparam i2c_addr_t BusAddress = 7'h2a;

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

    // Held updates keep I and give I - O plus the P of their own x when positive: P = -3 LSB
    // is left out, then P = 0.75 LSB
    step(model, "held 1", -8, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "held 2", 2, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    check_deriv(model, "held 2", -1320);

    // Exit at P = 3 LSB: O = 35586048 - 35782656 = -196608
    step(model, "exit after held", 8, 1, 0, 1, 0, 0, UPDATE_EXIT, 546, 35586048);
    check_deriv(model, "exit after held", 0);
    expect_equal("exit after held O", model.offset, -196608);

    // B = -49152, so I = 35586048 + 49152 + 3276 and O = -147456
    step(model, "normal 4", 8, 1, 0, 0, 0, 0, UPDATE_NORMAL, 546, 35638476);
    expect_equal("normal 4 O", model.offset, -147456);

    // A hold that fell between two entries hands back at the previous u. The
    // offset counts from I - O = 35785932, the integrator without the hand-back.
    step(model, "exit on hold_seen", 8, 1, 0, 1, 0, 0, UPDATE_EXIT, 546, 35586048);
    expect_equal("exit on hold_seen O", model.offset, -199884);

    // Swap preload with the new bank's P = 6 LSB keeps O = -199884
    step(model, "swap", 8, 1, 0, 0, 1, 0, UPDATE_SWAP, 546, 35389440);
    expect_equal("swap O", model.offset, -199884);

    // B = -49971: I = 35389440 + 49971 + 9828, S = 37022103 gives 564
    step(model, "bank 1 normal 1", 12, 1, 0, 0, 1, 0, UPDATE_NORMAL, 564, 35449239);
    check_deriv(model, "bank 1 normal 1", 240);
    expect_equal("bank 1 normal 1 O", model.offset, -149913);

    // B = -149913 >>> 2 = -37479: I = 35449239 + 37479 + 9828, S = 36823650 gives 561
    step(model, "bank 1 normal 2", 12, 1, 0, 0, 1, 0, UPDATE_NORMAL, 561, 35496546);
    check_deriv(model, "bank 1 normal 2", 180);
    expect_equal("bank 1 normal 2 O", model.offset, -112434);

    // Stopped wins over hold
    step(model, "stopped", 20, 0, 0, 0, 1, 0, UPDATE_STOPPED, 0, 0);
    expect_equal("stopped O", model.offset, 0);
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
    expect_equal("exit before start O", model.offset, -98304);
    step(model, "normal after exit", 4, 1, 0, 0, 0, 1600, UPDATE_NORMAL, 0, -72090);
    expect_equal("normal after exit O", model.offset, -73728);

    // Conditional integration still bleeds while I - O lies inside the
    // limits, and a held update keeps O. At u_max 548 an exit at x = -40
    // (P = -15 LSB) gives O = 983040, and the next update at x = 40 reaches
    // 1172 with B = 245760 and I - O at 546, so I = 36765696 - 245760 only.
    model = hand_model();
    model.cfg.u_max = 13'd548;
    step(model, "start below u_max", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "held before the bleed", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "exit at x = -40", -40, 1, 0, 0, 0, 0, UPDATE_EXIT, 546, 36765696);
    expect_equal("exit at x = -40 O", model.offset, 983040);
    step(model, "bleed at u_max", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 548, 36519936);
    expect_equal("bleed at u_max O", model.offset, 737280);
    expect_equal("bleed at u_max flag", model.sat_high, 1);
    expect_equal("bleed at u_max kept O", model.offset_dropped, 0);
    step(model, "held keeps O", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 36519936);
    expect_equal("held keeps O", model.offset, 737280);

    // The held value is I - O = 546, not I. A second exit before the first offset
    // has faded: O = 34799616 - 35782656
    step(model, "second exit", 40, 1, 0, 0, 0, 0, UPDATE_EXIT, 546, 34799616);
    expect_equal("second exit O", model.offset, -983040);
    step(model, "stop before the start", 0, 0, 0, 0, 0, 0, UPDATE_STOPPED, 0, 0);
    step(model, "start clears O", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    expect_equal("start clears O", model.offset, 0);

    // A limit lowered during a hold, with the default design. The start at
    // vref 821 and kff 65535 puts I at 820 LSB, and u_max drops to 700 before
    // the exit at x = 80 (P = 25 LSB), which preloads I = 675 and O = -145 LSB.
    // The next update finds I - O = 820 above 700 with B = -36.25 LSB, so it
    // drops O and adds only dI = 29500. Once the error turns negative u
    // leaves the limit.
    model = new();
    model.cfg.kff = 16'd65535;
    step(model, "start at 820", 0, 1, 0, 0, 0, 821, UPDATE_START, 820, 53739520);
    step(model, "held at 820", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 820, 53739520);
    model.cfg.u_max = 13'd700;
    step(model, "exit under u_max 700", 80, 1, 0, 0, 0, 0, UPDATE_EXIT, 700, 44236800);
    expect_equal("exit under u_max 700 O", model.offset, -9502720);
    step(model, "offset dropped", 80, 1, 0, 0, 0, 0, UPDATE_NORMAL, 700, 44266300);
    expect_equal("offset dropped O", model.offset, 0);
    expect_equal("offset dropped flag", model.offset_dropped, 1);
    expect_equal("offset dropped sat_high", model.sat_high, 0);
    step(model, "error turns negative", -8, 1, 0, 0, 0, 0, UPDATE_NORMAL, 386, 44263350);
    check_deriv(model, "error turns negative", -4576);

    // The same limit written while held updates follow reaches u through
    // them, and raising it again gives the held value back. The exit then moves u by 0.
    model = new();
    model.cfg.kff = 16'd65535;
    step(model, "start for held limits", 0, 1, 0, 0, 0, 821, UPDATE_START, 820, 53739520);
    step(model, "first held", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 820, 53739520);
    model.cfg.u_max = 13'd700;
    step(model, "held under u_max 700", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 700, 53739520);
    model.cfg.u_max = 13'd2047;
    step(model, "held with u_max restored", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 820, 53739520);
    model.cfg.u_max = 13'd700;
    step(model, "held under u_max 700 again", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 700, 53739520);
    step(model, "exit after held limits", 80, 1, 0, 0, 0, 0, UPDATE_EXIT, 700, 44236800);
    expect_equal("exit after held limits O", model.offset, -9502720);

    // The same limit written between two updates with no held one between
    // them still clamps the exit target
    model = new();
    model.cfg.kff = 16'd65535;
    step(model, "start at 820 again", 0, 1, 0, 0, 0, 821, UPDATE_START, 820, 53739520);
    model.cfg.u_max = 13'd700;
    step(model, "exit on hold_seen at u_max 700", 80, 1, 0, 1, 0, 0, UPDATE_EXIT, 700, 44236800);

    // An exit on a new bank is an exit: O = 35389440 - 35782656
    model = hand_model();
    model.bank_coef[1] = '{kp: 16'd12288, ki: 16'd3276, kd: 16'd3840, kf: 16'd49152};
    step(model, "start before the bank change", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "held before the bank change", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "exit on bank 1", 8, 1, 0, 0, 1, 0, UPDATE_EXIT, 546, 35389440);
    expect_equal("exit on bank 1 O", model.offset, -393216);

    // B = -98304: I = 35389440 + 98304 + 6552, S = 35887512 gives 547
    step(model, "normal after the exit on bank 1", 8, 1, 0, 0, 1, 0, UPDATE_NORMAL, 547, 35494296);
    expect_equal("normal after the exit on bank 1 O", model.offset, -294912);

    // Swap back before O has faded: I = 547 * 2^16 - 196608, O stays -294912
    step(model, "swap with O left", 8, 1, 0, 0, 0, 0, UPDATE_SWAP, 547, 35651584);
    expect_equal("swap with O left O", model.offset, -294912);

    // B = -73728: I = 35651584 + 73728 + 3276, S = 35925196 gives 548
    step(model, "normal after the swap", 8, 1, 0, 0, 0, 0, UPDATE_NORMAL, 548, 35728588);
    expect_equal("normal after the swap O", model.offset, -221184);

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

  // Register map
  task automatic test_reg_map();
    reg_file_model regs;

    // Ranges, reserved bits and access kinds at their edges
    expect_equal("VID 960", reg_file_model::classify(AddrVid, 16'd960), WRITE_SETTING);
    expect_equal("VID 959", reg_file_model::classify(AddrVid, 16'd959), WRITE_REFUSED);
    expect_equal("VID 1920", reg_file_model::classify(AddrVid, 16'd1920), WRITE_SETTING);
    expect_equal("VID 1921", reg_file_model::classify(AddrVid, 16'd1921), WRITE_REFUSED);
    expect_equal("slew rate 0", reg_file_model::classify(AddrSlewRate, 16'd0), WRITE_REFUSED);
    expect_equal("u_max 8191", reg_file_model::classify(AddrCompUMax, 16'd8191), WRITE_SETTING);
    expect_equal("u_max bit 13", reg_file_model::classify(AddrCompUMax, 16'h2000), WRITE_REFUSED);
    expect_equal("kff 65535", reg_file_model::classify(AddrCompKff, 16'hffff), WRITE_SETTING);
    expect_equal("OC_TOTAL bit 11", reg_file_model::classify(AddrOcTotal, 16'h0800), WRITE_REFUSED);
    expect_equal("OC_TOTAL both fields", reg_file_model::classify(AddrOcTotal, 16'hf7ff),
                 WRITE_SETTING);
    expect_equal("window M 0", reg_file_model::classify(AddrDetWindow, 16'h0120), WRITE_REFUSED);
    expect_equal("window D 9", reg_file_model::classify(AddrDetWindow, 16'h0194), WRITE_REFUSED);
    expect_equal("window C 7", reg_file_model::classify(AddrDetWindow, 16'h0788), WRITE_SETTING);
    expect_equal("predict bit 7", reg_file_model::classify(AddrDetPredict, 16'h0080),
                 WRITE_REFUSED);
    expect_equal("step max below min", reg_file_model::classify(AddrFastStepClocks, 16'h0708),
                 WRITE_REFUSED);
    expect_equal("step max at min", reg_file_model::classify(AddrFastStepClocks, 16'h0808),
                 WRITE_SETTING);
    expect_equal("ton_min 128", reg_file_model::classify(AddrDpwmTonMin, 16'd128), WRITE_REFUSED);
    expect_equal("populated 0", reg_file_model::classify(AddrDpwmPopulated, 16'd0), WRITE_REFUSED);
    expect_equal("populated 8", reg_file_model::classify(AddrDpwmPopulated, 16'd8), WRITE_SETTING);
    expect_equal("trim limit 512", reg_file_model::classify(AddrBalTrimLimit, 16'd512),
                 WRITE_REFUSED);
    expect_equal("ADC lost 16", reg_file_model::classify(AddrAdcLostClocks, 16'd16), WRITE_REFUSED);
    expect_equal("status register", reg_file_model::classify(AddrCompDuty, 16'd0), WRITE_REFUSED);
    expect_equal("unmapped", reg_file_model::classify(8'h37, 16'd0), WRITE_REFUSED);
    expect_equal("swap 1", reg_file_model::classify(AddrBankSwap, 16'd1), WRITE_SWAP);
    expect_equal("swap 2", reg_file_model::classify(AddrBankSwap, 16'd2), WRITE_REFUSED);
    expect_equal("fault clear 1", reg_file_model::classify(AddrFaultClear, 16'd1),
                 WRITE_FAULT_CLEAR);
    expect_equal("coefficient", reg_file_model::classify(AddrCoef1Kf, 16'd0), WRITE_COEF);
    expect_equal("follow margin 255", reg_file_model::classify(AddrFastFollow, 16'd255),
                 WRITE_SETTING);
    expect_equal("follow margin bit 8", reg_file_model::classify(AddrFastFollow, 16'h0100),
                 WRITE_REFUSED);
    expect_equal("minimum count 0", reg_file_model::classify(AddrPhMinActive, 16'd0), WRITE_REFUSED);
    expect_equal("minimum count 9", reg_file_model::classify(AddrPhMinActive, 16'd9), WRITE_REFUSED);
    expect_equal("minimum count 8", reg_file_model::classify(AddrPhMinActive, 16'd8), WRITE_SETTING);

    // Fields land in the settings the models read
    regs = new();
    if (regs.cfg != CfgDefault) fail("settings do not start at their reset values");
    regs.apply(AddrCompUMin, 16'd100);
    regs.apply(AddrCompUMax, 16'd1500);
    regs.apply(AddrCompKff, 16'd30000);
    regs.apply(AddrDetWindow, 16'h0236);
    regs.apply(AddrFastStepClocks, 16'h4010);
    regs.apply(AddrDpwmPopulated, 16'd5);
    regs.apply(AddrCoef1Ki, 16'd1234);
    regs.apply(AddrCoef0Kf, 16'd40000);
    expect_equal("u_min", regs.cfg.comp.u_min, 100);
    expect_equal("u_max", regs.cfg.comp.u_max, 1500);
    expect_equal("kff", regs.cfg.comp.kff, 30000);
    expect_equal("window", regs.cfg.detect.window, 6);
    expect_equal("delay", regs.cfg.detect.delay, 3);
    expect_equal("confirm", regs.cfg.detect.confirm, 2);
    expect_equal("step min", regs.cfg.fast.step_min_clocks, 16);
    expect_equal("step max", regs.cfg.fast.step_max_clocks, 64);
    expect_equal("populated", regs.cfg.dpwm.populated, 5);
    expect_equal("bank 1 Ki", regs.bank_coef[1].ki, 1234);
    expect_equal("bank 1 Kp untouched", regs.bank_coef[1].kp, PidCoefDefault.kp);
    expect_equal("bank 0 Kf", regs.bank_coef[0].kf, 40000);
    expect_equal("follow margin at reset", regs.cfg.fast.follow_margin, 12);
    expect_equal("minimum count at reset", regs.cfg.phase.min_active, 1);
    regs.apply(AddrFastFollow, 16'd20);
    regs.apply(AddrPhMinActive, 16'd3);
    expect_equal("follow margin", regs.cfg.fast.follow_margin, 20);
    expect_equal("minimum count", regs.cfg.phase.min_active, 3);
    regs.reset();
    if (regs.cfg != CfgDefault || regs.bank_coef[1] != PidCoefDefault) fail("reset kept a write");
  endtask

  // Bus waveforms, one level per clock. The lines are the wired-AND levels,
  // so a waveform stands for the controller and the target together. It is
  // a class because Verilator would expand module functions at every call.
  localparam int BusLowClocks = 40;
  localparam int BusHighClocks = 40;
  localparam int BusConditionClocks = 60;
  localparam int BusStretchClocks = 600;
  localparam int BusDataDelay = 5;
  localparam int StretchAfterFall = 24;

  typedef struct {
    int        index;
    reg_addr_t addr;
    reg_data_t data;
  } wave_write_t;

  class bus_wave;
    bit          scl     [$];
    bit          sda     [$];
    bit          oe      [$];
    int          requests[$];

    // Accepted writes, at the clock the design's units would see them
    wave_write_t writes  [$];

    function void hold(int clocks, bit scl_level, bit sda_level, bit oe_level = 1'b0);
      repeat (clocks) begin
        scl.push_back(scl_level);
        sda.push_back(sda_level);
        oe.push_back(oe_level);
      end
    endfunction

    function bit sda_now();
      return sda.size() == 0 ? 1'b1 : sda[$];
    endfunction

    // START or repeated START
    function void start();
      hold(BusDataDelay, 1'b0, sda_now());
      hold(BusLowClocks - BusDataDelay, 1'b0, 1'b1);
      hold(BusHighClocks, 1'b1, 1'b1);
      hold(BusConditionClocks, 1'b1, 1'b0);
    endfunction

    function void stop();
      hold(BusDataDelay, 1'b0, sda_now());
      hold(BusLowClocks, 1'b0, 1'b0);
      hold(BusHighClocks, 1'b1, 1'b0);
      hold(BusConditionClocks, 1'b1, 1'b1);
    endfunction

    function void send_bit(bit value);
      hold(BusDataDelay, 1'b0, sda_now());
      hold(BusLowClocks - BusDataDelay, 1'b0, value);
      hold(BusHighClocks, 1'b1, value);
    endfunction

    // A byte and its ninth bit. With a stretch the target holds SCL low
    // after the eighth bit, from the clock of its request.
    function void send_byte(logic [7:0] data, bit ack, bit stretch = 1'b0);
      for (int k = 7; k >= 0; k--) send_bit(data[k]);
      if (stretch) begin
        requests.push_back(scl.size() + StretchAfterFall);
        hold(StretchAfterFall, 1'b0, sda_now());
        hold(BusStretchClocks, 1'b0, !ack, 1'b1);
      end
      send_bit(!ack);
    endfunction

    function void write(reg_addr_t pointer, reg_data_t values[$], bit acks[$],
                        i2c_addr_t address = BusAddress);
      wave_write_t entry;

      start();
      send_byte({address, 1'b0}, address == BusAddress);
      if (address != BusAddress) return;
      send_byte(pointer, 1'b1);
      foreach (values[k]) begin
        send_byte(values[k][15:8], 1'b1);
        send_byte(values[k][7:0], acks[k], 1'b1);
        if (!acks[k]) break;
        entry.index = requests[$] + 2;
        entry.addr = pointer + reg_addr_t'(k);
        entry.data = values[k];
        writes.push_back(entry);
      end
    endfunction
  endclass

  // Level k shows in the clock after the k-th edge. The stand-in takes a
  // write half a clock into the clock before it applies, so it runs no
  // race with the edge that reads it.
  task automatic play_wave(bus_wave wave);
    foreach (wave.scl[k]) begin
      @(posedge clk);
      bus_scl <= wave.scl[k];
      bus_sda <= wave.sda[k];
      bus_scl_oe <= wave.oe[k];
      if (wave.writes.size() > 0 && wave.writes[0].index == k) begin
        #0.5ns;
        standin_comp.write(wave.writes[0].addr, wave.writes[0].data);
        void'(wave.writes.pop_front());
      end
    end
  endtask

  // Passive bus monitor on hand-made waveforms
  task automatic test_bus_monitor();
    bus_wave wave;
    i2c_monitor bus;
    int requests[$];
    reg_addr_t addrs[$];
    reg_data_t datas[$];
    bit answers[$];
    int address_acks;
    int address_nacks;
    int read_end;
    int pointer_after_reads;

    wave = new();
    wave.hold(50, 1'b1, 1'b1);

    // Two registers in one transfer, the second refused, then the rest ignored
    wave.write(8'h31, '{16'h0123, 16'hABCD, 16'h5555}, '{1'b1, 1'b0, 1'b1});
    wave.send_byte(8'h55, 1'b0);
    wave.stop();

    // Another target's address is ignored until the next START
    wave.write(8'h30, '{16'h1111}, '{1'b1}, 7'h2b);
    wave.send_byte(8'h30, 1'b1);
    wave.send_byte(8'h00, 1'b1);
    wave.send_byte(8'h01, 1'b1);

    // A read of two registers from 0x40, the controller acknowledging the
    // first second byte and not the last, then a read of one register from
    // where the pointer stands
    wave.start();
    wave.send_byte({BusAddress, 1'b0}, 1'b1);
    wave.send_byte(8'h40, 1'b1);
    wave.start();
    wave.send_byte({BusAddress, 1'b1}, 1'b1);
    wave.send_byte(8'h00, 1'b1);
    wave.send_byte(8'h00, 1'b1);
    wave.send_byte(8'h00, 1'b1);
    wave.send_byte(8'h00, 1'b0);
    wave.stop();
    wave.start();
    wave.send_byte({BusAddress, 1'b1}, 1'b1);
    wave.send_byte(8'h00, 1'b1);
    wave.send_byte(8'h00, 1'b0);
    wave.stop();
    read_end = wave.scl.size();
    wave.write(8'h60, '{16'h0009}, '{1'b1});
    wave.stop();

    // Spikes of 18 clocks on either line leave the idle bus idle
    wave.hold(50, 1'b1, 1'b1);
    wave.hold(18, 1'b1, 1'b0);
    wave.hold(50, 1'b1, 1'b1);
    wave.hold(18, 1'b0, 1'b1);
    wave.hold(100, 1'b1, 1'b1);

    bus = new(BusAddress);
    address_acks = 0;
    address_nacks = 0;
    foreach (wave.scl[k]) begin
      bus.tick(wave.scl[k], wave.sda[k]);
      if (bus.write_request) begin
        requests.push_back(k + 2);
        addrs.push_back(bus.write_addr);
        datas.push_back(bus.write_data);
      end
      if (bus.write_answer) answers.push_back(bus.write_acked);
      if (k == read_end - 1) pointer_after_reads = int'(bus.pointer);
      if (bus.address_answer && bus.address_acked == bus.address_matched) begin
        if (bus.address_matched) address_acks++;
        else address_nacks++;
      end else if (bus.address_answer) begin
        fail("address answer does not follow the address");
      end
    end

    // Requests in the clock the target's stretch starts
    expect_equal("requests", requests.size(), 3);
    expect_equal("waveform requests", wave.requests.size(), 3);
    foreach (requests[k]) begin
      if (k >= wave.requests.size()) break;
      expect_equal($sformatf("request %0d clock", k), requests[k], wave.requests[k]);
    end
    if (requests.size() == 3) begin
      expect_equal("first address", addrs[0], 8'h31);
      expect_equal("first data", datas[0], 16'h0123);
      expect_equal("second address", addrs[1], 8'h32);
      expect_equal("second data", datas[1], 16'hABCD);
      expect_equal("write after the reads", addrs[2], 8'h60);
    end
    expect_equal("answers", answers.size(), 3);
    if (answers.size() == 3) begin
      expect_equal("first answer", answers[0], 1);
      expect_equal("second answer", answers[1], 0);
      expect_equal("third answer", answers[2], 1);
    end
    expect_equal("addresses acknowledged", address_acks, 5);
    expect_equal("addresses refused", address_nacks, 1);
    expect_equal("pointer after the reads", pointer_after_reads, 8'h43);
    expect_equal("pointer", bus.pointer, 8'h61);
    expect_equal("STARTs", bus.starts, 6);
    expect_equal("STOPs", bus.stops, 4);
  endtask

  // Phase-count gain: Kp, Ki and Kd scaled by 2^g, g taken at a cycle start,
  // in a hold and at a rising count
  task automatic test_gain_shift();
    compensator_model model;
    int expected_shift[9] = '{3, 3, 2, 1, 1, 0, 0, 0, 0};
    int expected_loads[8] = '{0, 2, 2, 3, 3, 1, 1, 0};
    int loads[$];

    for (int count = 0; count <= NumPhases; count++) begin
      expect_equal($sformatf("gain shift at %0d phases", count),
                   compensator_model::gain_shift_of(count), expected_shift[count]);
    end

    // A falling count waits for a cycle start, and the update after it is a
    // normal update under the new g with I kept. At g = 3, P = 49152 * 4 * 4
    // (12 LSB), dI = 13104, dx = 4 - X[4] = 4 and D = 240 + 960 = 1200 (75 LSB).
    model = hand_model();
    step(model, "start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    model.tick_gain(1'b0, 1);
    expect_equal("g before the cycle start", model.gain_shift, 0);
    step(model, "normal at g = 0", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 577, 35784294);
    model.tick_gain(1'b1, 1);
    expect_equal("g after the cycle start", model.gain_shift, 3);
    step(model, "count change", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 633, 35797398);
    check_deriv(model, "count change", 1200);
    expect_equal("count change O", model.offset, 0);
    step(model, "normal at g = 3", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 655, 35810502);

    // Counts with the same shift change nothing
    model.tick_gain(1'b1, 1);
    model.tick_gain(1'b1, 0);
    step(model, "same shift", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 667, 35823606);

    // A change that reaches an exit is absorbed by the exit preload, which
    // records g, so the next update bleeds a quarter of the offset only:
    // O = 35684352 - 35823606 = -139254, B = -34814
    step(model, "held before the change", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35823606);
    model.tick_gain(1'b1, 8);
    step(model, "exit at g = 0", 4, 1, 0, 0, 0, 0, UPDATE_EXIT, 546, 35684352);
    expect_equal("exit O", model.offset, -139254);
    step(model, "normal after the exit", 4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 546, 35720804);
    expect_equal("O after a quarter", model.offset, -104440);

    // And a change that reaches a start by the start preload
    step(model, "stopped", 0, 0, 0, 0, 0, 0, UPDATE_STOPPED, 0, 0);
    model.tick_gain(1'b1, 4);
    step(model, "start at g = 1", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "normal after the start", 0, 1, 0, 0, 0, 0, UPDATE_NORMAL, 546, 35782656);

    // Gain change both ways with Kp = Kd = 1.0, no integral and Kf = 0, so I stays
    // at 546 LSB and u = 546 + P + D. At x = 40 P is 10 LSB x 2^g. The history is
    // kept, so the first dx over four samples reaches back to the start's 0.
    model = new();
    model.bank_coef[0] = '{kp: 16'd4096, ki: 16'd0, kd: 16'd256, kf: 16'd0};
    step(model, "ramp start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "P and D at g = 0", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 566, 35782656);
    step(model, "P at g = 0", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 556, 35782656);
    check_history(model, "before the rise of g", '{40, 40, 0, 0});
    model.tick_gain(1'b1, 1);
    step(model, "g up to 3", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 646, 35782656);
    check_deriv(model, "g up to 3", 320);
    step(model, "g = 3, X[4] still 0", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 646, 35782656);
    step(model, "g = 3, history full", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 626, 35782656);
    model.tick_gain(1'b0, 8);
    expect_equal("g after a rise to eight", model.gain_shift, 0);
    step(model, "g down to 0", 40, 1, 0, 0, 0, 0, UPDATE_NORMAL, 556, 35782656);

    // The offset comes out whole at a change of g. The exit at x = 80 (P = 20)
    // leaves O = -20 LSB, and the update at g = 2 (P = 80) has I back at 546.
    model = new();
    model.bank_coef[0] = '{kp: 16'd4096, ki: 16'd0, kd: 16'd0, kf: 16'd0};
    step(model, "offset start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "offset held", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "offset exit", 80, 1, 0, 0, 0, 0, UPDATE_EXIT, 546, 34471936);
    expect_equal("exit O", model.offset, -1310720);
    model.tick_gain(1'b1, 2);
    step(model, "whole offset out", 80, 1, 0, 0, 0, 0, UPDATE_NORMAL, 626, 35782656);
    expect_equal("O after the change of g", model.offset, 0);
    step(model, "after the whole offset", 80, 1, 0, 0, 0, 0, UPDATE_NORMAL, 626, 35782656);

    // With u_max lowered to 500 in the hold, I - O = 546 lies past it and B = O
    // moves I up towards it, so the offset is dropped instead and I stays at 480
    model = new();
    model.bank_coef[0] = '{kp: 16'd4096, ki: 16'd0, kd: 16'd0, kf: 16'd0};
    step(model, "drop start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "drop held", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    model.cfg.u_max = 13'd500;
    step(model, "drop exit", 80, 1, 0, 0, 0, 0, UPDATE_EXIT, 500, 31457280);
    expect_equal("drop exit O", model.offset, -4325376);
    model.tick_gain(1'b1, 2);
    step(model, "offset dropped at the change of g", 80, 1, 0, 0, 0, 0, UPDATE_NORMAL, 500, 31457280);
    expect_equal("O dropped", model.offset, 0);
    if (!model.offset_dropped) fail("offset not reported dropped at the change of g");

    // A bank swap and a count change in one update give one swap preload under
    // the new g (P = 8192 x 2 x 80 x 4, 80 LSB). It keeps O, and the next update
    // bleeds a quarter: B = -5 LSB, u = 80 + 466 + 5.
    model = new();
    model.bank_coef[0] = '{kp: 16'd4096, ki: 16'd0, kd: 16'd0, kf: 16'd0};
    model.bank_coef[1] = '{kp: 16'd8192, ki: 16'd0, kd: 16'd0, kf: 16'd0};
    step(model, "swap start", 0, 1, 0, 0, 0, 1280, UPDATE_START, 546, 35782656);
    step(model, "swap held", 0, 1, 1, 1, 0, 0, UPDATE_HELD, 546, 35782656);
    step(model, "swap exit", 80, 1, 0, 0, 0, 0, UPDATE_EXIT, 546, 34471936);
    model.tick_gain(1'b1, 4);
    step(model, "swap and count change", 80, 1, 0, 0, 1, 0, UPDATE_SWAP, 546, 30539776);
    expect_equal("O kept by the swap", model.offset, -1310720);
    step(model, "after both", 80, 1, 0, 0, 1, 0, UPDATE_NORMAL, 551, 30867456);
    expect_equal("O after a quarter", model.offset, -983040);

    // Rising counts load g in any clock. After reset the previous count is 8,
    // so a first count of 1 is no rise and leaves g at 0.
    model = new();
    model.tick_gain(1'b0, 1);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 2);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 1);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b1, 1);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 0);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 4);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 3);
    loads.push_back(model.gain_shift);
    model.tick_gain(1'b0, 8);
    loads.push_back(model.gain_shift);
    expect_equal("count steps", loads.size(), 8);
    foreach (loads[k]) begin
      expect_equal($sformatf("g after count step %0d", k + 1), loads[k], expected_loads[k]);
    end

    // Reset puts the previous count back to 8, so 1 then 2 is a rise only on
    // the second clock
    model.tick_gain(1'b1, 1);
    model.reset();
    expect_equal("g after reset", model.gain_shift, 0);
    model.tick_gain(1'b0, 2);
    expect_equal("2 after reset", model.gain_shift, 0);
    model.tick_gain(1'b0, 1);
    model.tick_gain(1'b0, 2);
    expect_equal("1 then 2 after reset", model.gain_shift, 2);

    // Scaled coefficients clamp at 65535: P = 65535 * 4 * 4
    model = new();
    model.bank_coef[0].kp = 16'd10000;
    model.tick_gain(1'b1, 1);
    step(model, "start with a clamped Kp", 4, 1, 0, 0, 0, 0, UPDATE_START, 0, -1048560);
  endtask

  // Derivative span and shift. With Kd = 1.0 and Kf = 0, D = (Kd * dx + 32) >>> 6 is
  // 4 x dx at g_d = 0 and 8 x dx at g_d = 1, so a ramp of one code per update settles
  // at D = 4 x 2^g after m updates.
  function automatic void check_history(compensator_model model, string label,
                                        longint expected[4]);
    foreach (expected[k]) begin
      expect_equal($sformatf("%s X[%0d]", label, k + 1), model.deriv_history[k], expected[k]);
    end
  endfunction

  task automatic test_derivative_span();
    compensator_model model;
    int expected_span[9] = '{4, 4, 4, 1, 1, 1, 1, 1, 1};
    int expected_shift[9] = '{1, 1, 0, 1, 1, 0, 0, 0, 0};
    longint ramp_deriv[4][6] = '{
        '{4, 4, 4, 4, 4, 4},
        '{8, 8, 8, 8, 8, 8},
        '{4, 8, 12, 16, 16, 16},
        '{8, 16, 24, 32, 32, 32}
    };
    int count_of[4] = '{8, 4, 2, 1};

    for (int count = 0; count <= NumPhases; count++) begin
      int shift = compensator_model::gain_shift_of(count);
      expect_equal($sformatf("span at %0d phases", count),
                   compensator_model::derivative_span(shift), expected_span[count]);
      expect_equal($sformatf("derivative shift at %0d phases", count),
                   compensator_model::derivative_shift(shift), expected_shift[count]);
    end

    // Ramp at every gain shift, from a start that fills the history with 0
    for (int shift = 0; shift < 4; shift++) begin
      string what = $sformatf("g = %0d", shift);
      model = new();
      model.bank_coef[0] = '{kp: 16'd0, ki: 16'd0, kd: 16'd256, kf: 16'd0};
      model.tick_gain(1'b1, count_of[shift]);
      expect_equal({what, " shift"}, model.gain_shift, shift);
      step(model, {what, " start"}, 0, 1, 0, 0, 0, 0, UPDATE_START, 0, 0);
      check_history(model, {what, " start"}, '{0, 0, 0, 0});
      for (int n = 0; n < 6; n++) begin
        string label = $sformatf("%s ramp %0d", what, n + 1);
        step(model, label, n + 1, 1, 0, 0, 0, 0, UPDATE_NORMAL, ramp_deriv[shift][n] >>> 4, 0);
        check_deriv(model, label, ramp_deriv[shift][n]);
      end
      check_history(model, {what, " ramp"}, '{6, 5, 4, 3});
    end

    // At g = 3, a held update leaves the history alone and the exit fills it. The hold
    // gives I - O = 0 at x = 100 with Kp = 0, so the exit preloads to 0.
    step(model, "held", 100, 1, 1, 1, 0, 0, UPDATE_HELD, 0, 0);
    check_history(model, "held", '{6, 5, 4, 3});
    check_deriv(model, "held", 32);
    step(model, "exit", 7, 1, 0, 0, 0, 0, UPDATE_EXIT, 0, 0);
    check_history(model, "exit", '{7, 7, 7, 7});
    check_deriv(model, "exit", 0);

    // dx = 9 - X[4] = 2, D = (512 * 2 + 32) >>> 6
    step(model, "after the exit", 9, 1, 0, 0, 0, 0, UPDATE_NORMAL, 1, 0);
    check_deriv(model, "after the exit", 16);
    check_history(model, "after the exit", '{9, 7, 7, 7});

    // A count change to g = 2 is a normal update over the history as it is:
    // dx = -3 - X[4] = -10, D = (256 * -10 + 32) >>> 6 = -40
    model.tick_gain(1'b1, 2);
    step(model, "count change", -3, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "count change", -40);
    check_history(model, "count change", '{-3, 9, 7, 7});

    // dx = -4 - X[4] = -11, D = (256 * -11 + 32) >>> 6 = -44
    step(model, "falling", -4, 1, 0, 0, 0, 0, UPDATE_NORMAL, 0, 0);
    check_deriv(model, "falling", -44);
    check_history(model, "falling", '{-4, -3, 9, 7});

    step(model, "stopped", -5, 0, 0, 0, 0, 0, UPDATE_STOPPED, 0, 0);
    check_history(model, "stopped", '{-5, -5, -5, -5});
    model.reset();
    check_history(model, "reset", '{0, 0, 0, 0});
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


  // Load-step detector
  function automatic detect_cfg_t plain_detect_cfg();
    detect_cfg_t cfg;

    cfg = CfgDefault.detect;
    cfg.window = 4'd4;
    cfg.delay = 4'd2;
    cfg.confirm = 3'd1;
    cfg.step_level = 12'd16;
    cfg.step_exit_level = 12'd6;
    cfg.release_level = 12'd20;
    cfg.release_exit_level = 12'd8;
    cfg.relock_step_level = 12'd24;
    cfg.predict_shift = 4'd3;
    cfg.predict_latency = 3'd2;
    cfg.predict_en = 1'b0;
    return cfg;
  endfunction

  function automatic detect_result_t detect_sample(detector_model model, int code, int vref = 0,
                                                   bit armed = 1'b1);
    detect_result_t result;

    result = model.classify(code, vref);
    model.confirm(result, armed);
    return result;
  endfunction

  task automatic test_detector_filter();
    detector_model  model;
    detect_result_t result;
    int             expected_d    [int];
    int             expected_slope[int];

    model = new();
    model.cfg = plain_detect_cfg();

    // Ramp of 1 LSB per sample settles at M D s = 8 from the 7th sample
    for (int n = 1; n <= 10; n++) begin
      result = detect_sample(model, n);
      expect_equal($sformatf("ramp fill %0d", n), result.fill, n <= 6);
      expect_equal($sformatf("ramp d %0d", n), result.d, n <= 6 ? 0 : 8);
      expect_equal($sformatf("ramp sum %0d", n), result.flags.sum, n < 4 ? n * (n + 1) / 2 : 4 * n - 6);
    end

    // Step of 10 after zeros: d runs 10, 20, 20, 20, 10, 0
    model.reset();
    expected_d = '{9: 10, 10: 20, 11: 20, 12: 20, 13: 10, 14: 0, 15: 0};
    expected_slope = '{8: 0, 9: 10, 10: 10, 11: 10, 12: 10, 13: 19, 14: 17, 15: 15};
    for (int n = 1; n <= 15; n++) begin
      result = detect_sample(model, n >= 9 ? 10 : 0);
      if (expected_d.exists(n)) expect_equal($sformatf("step d %0d", n), result.d, expected_d[n]);
      if (expected_slope.exists(n)) begin
        expect_equal($sformatf("step slope %0d", n), result.flags.slope, expected_slope[n]);
      end
      expect_equal($sformatf("step sample %0d", n), result.step_sample, n >= 10 && n <= 12);
      expect_equal($sformatf("step event %0d", n), result.flags.step_event, n == 11);
      expect_equal($sformatf("step return %0d", n), result.flags.step_return, n <= 8 || n == 14 || n == 15);
      expect_equal($sformatf("relock %0d", n), result.flags.relock, 0);
      if (n == 11) begin
        expect_equal("sum at 11", result.flags.sum, 30);
        expect_equal("past at 11", result.flags.past, 10);
      end
    end

    // Release mirror, and both returns on a fill sample
    model.reset();
    for (int n = 1; n <= 12; n++) begin
      result = detect_sample(model, n >= 9 ? -12 : 0);
      expect_equal($sformatf("release return %0d", n), result.flags.release_return, n <= 8);
      expect_equal($sformatf("release event %0d", n), result.flags.release_event, n == 11);
      if (n <= 6) expect_equal($sformatf("fill returns %0d", n), result.flags.step_return, 1);
    end

    // Clamped settings, 0 acts as 1 and 15 as 8
    model.reset();
    model.cfg.window = 4'd0;
    model.cfg.delay = 4'd15;
    for (int n = 1; n <= 12; n++) begin
      result = detect_sample(model, n == 11 ? 100 : 0);
      expect_equal($sformatf("M 0 D 15 fill %0d", n), result.fill, n <= 9);
      if (n == 11) expect_equal("M 0 D 15 d", result.d, 100);
    end
    model.cfg.window = 4'd1;
    model.cfg.delay = 4'd8;
    result = detect_sample(model, 0);
    expect_equal("same clamped setting is no restart", result.restart, 0);

    // Saturation at both ends through the predicted response. A reference
    // jump of 2047 with k = 15 gives p = 2047 on the first sample.
    model.reset();
    model.cfg.window = 4'd8;
    model.cfg.delay = 4'd8;
    model.cfg.predict_en = 1'b1;
    model.cfg.predict_latency = 3'd0;
    model.cfg.predict_shift = 4'd15;
    repeat (8) void'(detect_sample(model, 0, 0));
    result = detect_sample(model, -256, 2047);
    expect_equal("first predicted response", result.predicted, 2047);
    expect_equal("filter input clamp low", result.x, -2048);
    for (int n = 10; n <= 17; n++) result = detect_sample(model, -256, 2047);
    expect_equal("d clamps at -4096", result.d, -4096);

    // k = 0 settles the lag at once, then the fall gives p = -2047
    model.reset();
    model.cfg.predict_shift = 4'd0;
    repeat (8) void'(detect_sample(model, 0, 2047));
    model.cfg.predict_shift = 4'd15;
    result = detect_sample(model, 255, 0);
    expect_equal("predicted response of the fall", result.predicted, -2047);
    expect_equal("filter input clamp high", result.x, 2047);
    for (int n = 10; n <= 17; n++) result = detect_sample(model, 255, 0);
    expect_equal("d clamps at 4095", result.d, 4095);
  endtask

  task automatic test_detector_predict();
    detector_model  model;
    detect_result_t result;
    int             expected_p[$];

    // k = 1, L = 1, reference 100 from reset
    model = new();
    model.cfg = plain_detect_cfg();
    model.cfg.predict_en = 1'b1;
    model.cfg.predict_shift = 4'd1;
    model.cfg.predict_latency = 3'd1;
    expected_p = '{0, 50, 25, 13, 6, 3, 2, 1, 0, 0};
    foreach (expected_p[k]) begin
      result = detect_sample(model, 0, 100);
      expect_equal($sformatf("p of sample %0d", k + 1), result.predicted, expected_p[k]);
      expect_equal($sformatf("x of sample %0d", k + 1), result.x, -expected_p[k]);
    end
    expect_equal("lag after ten samples", model.lag, 25550);
    repeat (6) result = detect_sample(model, 0, 100);
    expect_equal("lag stops one LSB short", model.lag, 25599);

    // A fall floors towards minus infinity
    result = detect_sample(model, 0, 0);
    expect_equal("p while the fall is in the delay line", result.predicted, 0);
    result = detect_sample(model, 0, 0);
    expect_equal("p after a fall", result.predicted, -50);
    expect_equal("lag after a fall", model.lag, 12799);
    result = detect_sample(model, 0, 0);
    expect_equal("p after a fall, second", result.predicted, -25);

    // The lag runs while prediction is off, so turning it on has no transient
    model.reset();
    model.cfg.predict_en = 1'b0;
    repeat (3) result = detect_sample(model, 0, 100);
    expect_equal("p off", result.predicted, 0);
    model.cfg.predict_en = 1'b1;
    result = detect_sample(model, 0, 100);
    expect_equal("p turned on at sample 4", result.predicted, 13);

    // k = 0 follows the delayed reference exactly, L = 2 delays by two samples
    model.reset();
    model.cfg.predict_shift = 4'd0;
    model.cfg.predict_latency = 3'd2;
    for (int n = 1; n <= 5; n++) begin
      result = detect_sample(model, 0, 10 * n);
      expect_equal($sformatf("k 0 p %0d", n), result.predicted, 0);
      expect_equal($sformatf("L 2 lag %0d", n), model.lag, n <= 2 ? 0 : 10 * (n - 2) * 256);
    end

    // A restart keeps the lag and the delay line
    model.cfg.window = 4'd3;
    result = detect_sample(model, 0, 60);
    expect_equal("restart flagged", result.restart, 1);
    expect_equal("lag across a restart", model.lag, 40 * 256);
  endtask

  task automatic test_detector_runs();
    detector_model  model;
    detect_result_t result;

    // Confirmation after C + 1 step samples, C = 0 and 7
    model = new();
    model.cfg = plain_detect_cfg();
    model.cfg.step_level = 12'd0;
    model.cfg.confirm = 3'd0;
    for (int n = 1; n <= 9; n++) begin
      result = detect_sample(model, 0);
      expect_equal($sformatf("C 0 event %0d", n), result.flags.step_event, n == 7);
    end
    model.reset();
    model.cfg.confirm = 3'd7;
    for (int n = 1; n <= 40; n++) begin
      result = detect_sample(model, 0);
      expect_equal($sformatf("C 7 event %0d", n), result.flags.step_event, n == 14);
    end
    expect_equal("run saturates", model.step_run, 15);

    // Disarmed samples add nothing and clear the run
    model.reset();
    model.cfg.confirm = 3'd2;
    repeat (6) void'(detect_sample(model, 0));
    void'(detect_sample(model, 0));
    void'(detect_sample(model, 0));
    result = detect_sample(model, 0, 0, 1'b0);
    expect_equal("disarmed sample, no event", result.flags.step_event, 0);
    expect_equal("disarmed run", model.step_run, 0);
    void'(detect_sample(model, 0));
    void'(detect_sample(model, 0));
    result = detect_sample(model, 0);
    expect_equal("event three armed samples later", result.flags.step_event, 1);

    // Lowering C below the present run raises nothing
    model.reset();
    model.cfg.confirm = 3'd4;
    repeat (6) void'(detect_sample(model, 0));
    repeat (3) void'(detect_sample(model, 0));
    model.cfg.confirm = 3'd1;
    result = detect_sample(model, 0);
    expect_equal("C lowered below the run", result.flags.step_event, 0);

    // Restart on M in mid-stream: five fill samples, sums from a clean history
    model.reset();
    model.cfg = plain_detect_cfg();
    repeat (10) void'(detect_sample(model, 5));
    model.cfg.window = 4'd3;
    result = detect_sample(model, 5);
    expect_equal("restart sample", result.restart, 1);
    expect_equal("sum after restart", result.flags.sum, 5);
    expect_equal("past after restart", result.flags.past, 0);
    expect_equal("slope cleared", result.flags.slope, 0);
    result = detect_sample(model, 5);
    result = detect_sample(model, 5);
    expect_equal("third fill sum", result.flags.sum, 15);
    expect_equal("third fill past", result.flags.past, 5);
    void'(detect_sample(model, 5));
    result = detect_sample(model, 5);
    expect_equal("fifth sample still fill", result.fill, 1);
    result = detect_sample(model, 5);
    expect_equal("sixth sample real", result.fill, 0);
  endtask

  // Clocked view: d in T_n + 5, flags in T_n + 6, armed_i read in T_n + 5
  task automatic test_detector_timing();
    detector_model model;
    longint        d_clock;
    longint        sample_clock;
    int            events;

    model = new();
    model.cfg = plain_detect_cfg();
    model.cfg.step_level = 12'd0;
    model.cfg.confirm = 3'd0;
    events = 0;
    for (longint clock = 0; clock < 200; clock++) begin
      bit strobe;
      bit armed;

      strobe = clock % 16 == 3;
      armed = clock != 16 * 7 + 3 + 5;
      model.tick(strobe, 0, 0, armed);
      if (model.d_valid) begin
        d_clock = clock + 1;
        if ((d_clock - 3 - 5) % 16 != 0) fail($sformatf("d strobe in clock %0d", d_clock));
        expect_equal($sformatf("filled in clock %0d", d_clock), model.filled, d_clock > 16 * 5 + 8);
      end
      if (model.sample_valid) begin
        sample_clock = clock + 1;
        if ((sample_clock - 3 - 6) % 16 != 0) fail($sformatf("flags in clock %0d", sample_clock));
        if (model.sample.flags.step_event) begin
          events++;
          if (model.sample.index != 7 && model.sample.index != 9) begin
            fail($sformatf("event on sample %0d", model.sample.index));
          end
        end
        if (model.sample.index == 8) begin
          expect_equal("sample 8 armed low in T_n + 5", model.sample.flags.step_event, 0);
        end
      end
    end
    expect_equal("events from the clocked view", events, 2);
  endtask

  // Fast-response sequencer
  function automatic fast_cfg_t plain_fast_cfg();
    fast_cfg_t cfg;

    cfg = CfgDefault.fast;
    cfg.enable = 1'b1;
    cfg.step_min_clocks = 8'd8;
    cfg.step_max_clocks = 8'd96;
    cfg.release_max_clocks = 10'd384;
    cfg.lockout_clocks = 10'd192;
    cfg.step_gain = 8'd64;
    cfg.slope_gain = 8'd0;
    return cfg;
  endfunction

  function automatic detect_flags_t flags_of(bit step = 0, bit release_event = 0, bit relock = 0,
                                             bit step_return = 0, bit release_return = 0,
                                             int sum = 0, int past = 0, int slope = 0);
    detect_flags_t flags;

    flags.step_event = step;
    flags.release_event = release_event;
    flags.relock = relock;
    flags.step_return = step_return;
    flags.release_return = release_return;
    flags.sum = sum;
    flags.past = past;
    flags.slope = slope;
    return flags;
  endfunction

  // Tick until the model has passed the given clock, then give a sample in it
  function automatic void seq_idle_until(fast_seq_model model, longint clock, bit armed = 1'b1);
    while (model.clock < clock) model.tick(armed, 1'b0, no_flags());
  endfunction

  function automatic void seq_sample_at(fast_seq_model model, longint clock, detect_flags_t flags,
                                        bit armed = 1'b1);
    seq_idle_until(model, clock, armed);
    model.tick(armed, 1'b1, flags);
  endfunction

  function automatic void expect_mode(fast_seq_model model, string what, fast_mode_e mode);
    if (model.mode != mode) begin
      fail($sformatf("%s: mode %s in clock %0d, expected %s", what, model.mode.name(), model.clock,
                     mode.name()));
    end
  endfunction

  task automatic test_fast_seq_modes();
    fast_seq_model model;

    model = new();
    model.cfg = plain_fast_cfg();

    // Entry in clock 10, size (64 x 30 + 32) >>> 6 = 30
    seq_sample_at(model, 10, flags_of(.step(1), .sum(40), .past(10)));
    expect_mode(model, "entry", MODE_STEP);
    expect_equal("entry hold", model.hold(), 1);
    expect_equal("entry set_all", model.set_all(), 1);
    expect_equal("step count", model.step_count, 1);
    expect_equal("entry size", model.last_size, 30);
    // The entering sample's length lands in clock 13 but cannot end the STEP
    seq_idle_until(model, 14);
    expect_equal("entry length recorded", model.length, 30);
    expect_equal("entry length above the minimum does not end", model.length_ends, 0);

    // Update in clock 26 to (64 x 40 + 32) >>> 6 = 40, so STEP shows in clocks 11 to 50
    seq_sample_at(model, 26, flags_of(.sum(50), .past(999), .slope(999)));
    expect_equal("update size", model.last_size, 40);
    seq_idle_until(model, 30);
    expect_equal("second length ends the STEP", model.length_ends, 1);
    seq_idle_until(model, 50);
    expect_mode(model, "clock 50", MODE_STEP);
    seq_idle_until(model, 51);
    expect_mode(model, "clock 51", MODE_LINEAR);
    expect_equal("exit by size", model.exit_reason, EXIT_SIZE);
    expect_equal("release lockout", model.lockout(), 1);
    expect_equal("lockout is not a step lockout", model.lockout_step, 0);
    expect_equal("freeze in lockout", model.freeze(), 1);
    expect_equal("hold after exit", model.hold(), 0);

    // Release ignored in the lockout, but counted, and the return clears the block
    expect_equal("block after STEP", model.reentry_block, 1);
    seq_sample_at(model, 58, flags_of(.release_event(1), .step_return(1), .release_return(0)));
    expect_mode(model, "release in lockout", MODE_LINEAR);
    expect_equal("release counted", model.release_count, 1);
    expect_equal("block cleared", model.reentry_block, 0);

    // Lockout in clocks 51 to 242
    seq_idle_until(model, 242);
    expect_equal("lockout in clock 242", model.lockout(), 1);
    seq_idle_until(model, 243);
    expect_equal("lockout over in clock 243", model.lockout(), 0);
    expect_equal("freeze over", model.freeze(), 0);

    // RELEASE, then its return, then a STEP lockout
    seq_sample_at(model, 250, flags_of(.release_event(1), .step_return(1)));
    expect_mode(model, "release entry", MODE_RELEASE);
    expect_equal("release hold", model.hold(), 1);
    expect_equal("release set_all", model.set_all(), 0);
    seq_sample_at(model, 266, flags_of(.release_return(1), .step_return(1)));
    expect_mode(model, "release return", MODE_LINEAR);
    expect_equal("release exit reason", model.exit_reason, EXIT_RETURN);
    expect_equal("step lockout", model.lockout_step, 1);

    // Step ignored in the STEP lockout, relock enters
    seq_sample_at(model, 282, flags_of(.step(1)));
    expect_mode(model, "step in STEP lockout", MODE_LINEAR);
    expect_equal("ignored step counted", model.step_count, 2);
    expect_equal("ignored step deferred", model.deferred_step, 1);
    seq_sample_at(model, 298, flags_of(.relock(1), .sum(100), .past(20), .slope(8)));
    expect_mode(model, "relock entry", MODE_STEP);
    expect_equal("relock entry flag", model.relock_entry, 1);
    expect_equal("relock not counted", model.step_count, 2);
    expect_equal("relock size", model.last_size, 80);
    expect_equal("lockout ended by entry", model.lockout(), 0);
    expect_equal("deferred step cleared by the entry", model.deferred_step, 0);

    // Derivative return
    seq_sample_at(model, 314, flags_of(.step_return(1)));
    expect_mode(model, "step return", MODE_LINEAR);
    expect_equal("step exit reason", model.exit_reason, EXIT_RETURN);
    expect_equal("block cleared by the exit sample", model.reentry_block, 0);
  endtask

  task automatic test_fast_seq_limits();
    fast_seq_model model;
    longint        entry;
    int            shown;

    // Size below 4 lasts 4 clocks, maximum of 2 lasts 2 clocks
    model = new();
    model.cfg = plain_fast_cfg();
    model.cfg.step_min_clocks = 8'd2;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(0), .past(0), .slope(-100)));
    shown = 0;
    while (model.mode == MODE_STEP) begin
      shown++;
      model.tick(1'b1, 1'b0, no_flags());
    end
    expect_equal("short STEP clocks", shown, 4);
    expect_equal("short STEP reason", model.exit_reason, EXIT_SIZE);

    model.reset();
    model.cfg.step_max_clocks = 8'd2;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(300), .past(0)));
    shown = 0;
    while (model.mode == MODE_STEP) begin
      shown++;
      model.tick(1'b1, 1'b0, no_flags());
    end
    expect_equal("maximum of 2", shown, 2);
    expect_equal("maximum reason", model.exit_reason, EXIT_MAX);

    // Maximum lowered after the length has landed
    model.reset();
    model.cfg = plain_fast_cfg();
    seq_sample_at(model, 5, flags_of(.step(1), .sum(60), .past(0)));
    seq_idle_until(model, 20);
    model.cfg.step_max_clocks = 8'd15;
    model.tick(1'b1, 1'b0, no_flags());
    expect_mode(model, "maximum lowered", MODE_LINEAR);
    expect_equal("lowered maximum reason", model.exit_reason, EXIT_MAX);

    // An entry length above the minimum with no later sample runs to the maximum
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.step_max_clocks = 8'd50;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(20), .past(0)));
    entry = model.clock;
    while (model.mode == MODE_STEP) model.tick(1'b1, 1'b0, no_flags());
    expect_equal("entry length 20 cannot end", model.clock - entry, 50);
    expect_equal("ended by the maximum", model.exit_reason, EXIT_MAX);

    // An entry length at the minimum ends it
    model.reset();
    seq_sample_at(model, 5, flags_of(.step(1), .sum(8), .past(0)));
    entry = model.clock;
    while (model.mode == MODE_STEP) model.tick(1'b1, 1'b0, no_flags());
    expect_equal("entry length at the minimum", model.clock - entry, 8);

    // Slope gain and the clamp: (16 x 10 + 64 x 50 + 32) >>> 6 = 53
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.step_gain = 8'd16;
    model.cfg.slope_gain = 8'd64;
    model.cfg.step_max_clocks = 8'd40;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(30), .past(20), .slope(50)));
    expect_equal("slope sized", model.last_size, 53);
    model.cfg.step_max_clocks = 8'd96;
    seq_idle_until(model, 9);
    expect_equal("length clamped by the maximum of the decision clock", model.length, 40);

    // RELEASE maximum, lockout of 1 clock, relock during RELEASE
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.release_max_clocks = 10'd5;
    model.cfg.lockout_clocks = 10'd1;
    seq_sample_at(model, 5, flags_of(.release_event(1)));
    entry = model.clock;
    while (model.mode == MODE_RELEASE) model.tick(1'b1, 1'b0, no_flags());
    expect_equal("release maximum clocks", model.clock - entry, 5);
    expect_equal("release maximum reason", model.exit_reason, EXIT_MAX);
    expect_equal("one-clock lockout", model.lockout(), 1);
    model.tick(1'b1, 1'b0, no_flags());
    expect_equal("one-clock lockout over", model.lockout(), 0);
    model.cfg.release_max_clocks = 10'd384;
    seq_sample_at(model, 30, flags_of(.release_event(1)));
    seq_sample_at(model, 46, flags_of(.relock(1), .step_return(0), .sum(40), .past(0)));
    expect_mode(model, "relock from RELEASE", MODE_STEP);
    expect_equal("hold stays high", model.hold(), 1);
    seq_idle_until(model, 52);
    expect_mode(model, "relock STEP sized", MODE_STEP);

    // The re-entry block stops a relock from RELEASE too
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.lockout_clocks = 10'd0;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(8), .past(0)));
    seq_idle_until(model, 20);
    expect_mode(model, "minimum STEP over", MODE_LINEAR);
    expect_equal("no lockout at 0", model.lockout(), 0);
    seq_sample_at(model, 21, flags_of(.release_event(1)));
    seq_sample_at(model, 37, flags_of(.relock(1), .step(1)));
    expect_mode(model, "relock blocked", MODE_RELEASE);
    seq_sample_at(model, 53, flags_of(.release_return(1), .step_return(1)));
    expect_mode(model, "return from RELEASE", MODE_LINEAR);
    expect_equal("block cleared", model.reentry_block, 0);

    // Disarm in mid-STEP and run-time disable
    model.reset();
    model.cfg = plain_fast_cfg();
    seq_sample_at(model, 5, flags_of(.step(1), .sum(90), .past(0)));
    seq_idle_until(model, 12);
    model.tick(1'b0, 1'b0, no_flags());
    expect_mode(model, "disarmed", MODE_LINEAR);
    expect_equal("disarm reason", model.exit_reason, EXIT_DISARM);
    expect_equal("no lockout after disarm", model.lockout(), 0);
    expect_equal("no block after disarm", model.reentry_block, 0);
    model.cfg.enable = 1'b0;
    seq_sample_at(model, 30, flags_of(.step(1), .sum(90), .past(0)));
    expect_mode(model, "disabled", MODE_LINEAR);
    expect_equal("counted while disabled", model.step_count, 2);

    // Count saturation
    model.step_count = 65534;
    seq_sample_at(model, 46, flags_of(.step(1)));
    seq_sample_at(model, 62, flags_of(.step(1)));
    expect_equal("count saturates", model.step_count, 65535);
  endtask

  // Sizing gains scaled by 8/N of the populated count
  // Follow-on STEP. With step_gain 64, no slope gain and eight phases the size
  // is the jump itself and the margin is 12 clocks. The entry at clock 5 sizes
  // 20, which cannot end the STEP, and the sample at 21 sizes 28, so the STEP
  // shows from clock 6 to 33 and its sized exit arms a follow-on with Q = 28.
  function automatic fast_seq_model follow_model();
    fast_seq_model model;

    model = new();
    model.cfg = plain_fast_cfg();
    seq_sample_at(model, 5, flags_of(.step(1), .sum(30), .past(10)));
    seq_sample_at(model, 21, flags_of(.sum(38), .past(999)));
    seq_idle_until(model, 33);
    expect_mode(model, "STEP before its sized exit", MODE_STEP);
    model.tick(1'b1, 1'b0, no_flags());
    expect_equal("sized exit", model.exit_reason, EXIT_SIZE);
    expect_mode(model, "after the sized exit", MODE_LINEAR);
    expect_equal("follow-on armed", model.follow_armed, 1);
    expect_equal("Q", model.follow_length, 28);
    return model;
  endfunction

  task automatic test_fast_seq_follow();
    fast_seq_model model;

    expect_equal("follow margin at reset", CfgDefault.fast.follow_margin, 12);

    // A probe at clock 37 sizing 41 > 28 + 12 enters in clock 40. It keeps
    // the reference 10 of the first STEP, so its entering length is 41 and
    // ends it in clock 81, which arms the next follow-on with Q = 41.
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.relock(1), .sum(51), .past(45), .slope(3)));
    expect_equal("probe taken", model.probe_taken, 1);
    expect_mode(model, "while the probe sizes", MODE_LINEAR);
    seq_idle_until(model, 40);
    expect_mode(model, "before the probe result", MODE_LINEAR);
    model.tick(1'b1, 1'b0, no_flags());
    expect_equal("follow-on entry", model.follow_entry, 1);
    expect_mode(model, "after the follow-on entry", MODE_STEP);
    expect_equal("follow-on disarmed by its entry", model.follow_armed, 0);
    expect_equal("lockout ended", model.lockout(), 0);
    expect_equal("follow-on not counted", model.step_count, 1);
    expect_equal("follow-on reference", model.sum_ref, 10);
    expect_equal("follow-on entering size", model.last_size, 41);
    seq_idle_until(model, 81);
    expect_mode(model, "last clock of the follow-on STEP", MODE_STEP);
    model.tick(1'b1, 1'b0, no_flags());
    expect_equal("follow-on ends by its entering size", model.exit_reason, EXIT_SIZE);
    expect_equal("follow-on entering size arms the next", model.follow_armed, 1);
    expect_equal("Q of the next follow-on", model.follow_length, 41);

    // A probe at exactly Q + margin does not qualify and the follow-on stays
    // armed for the next one
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.relock(1), .sum(50), .past(40)));
    seq_idle_until(model, 44);
    expect_mode(model, "after a probe at the margin", MODE_LINEAR);
    expect_equal("still armed", model.follow_armed, 1);
    seq_sample_at(model, 53, flags_of(.relock(1), .sum(60), .past(40)));
    seq_idle_until(model, 57);
    expect_mode(model, "after the second probe", MODE_STEP);

    // A probe result lands in its clock even when that clock's sample
    // returns, because the follow-on is read at the start of the clock
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.relock(1), .sum(51), .past(45)));
    seq_sample_at(model, 40, flags_of(.step_return(1)));
    expect_mode(model, "entry beside a return", MODE_STEP);

    // A return disarms, so a later relock sample is not a probe. In the
    // RELEASE lockout it starts STEP as a relock entry instead.
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.step_return(1)));
    expect_equal("disarmed by a return", model.follow_armed, 0);
    seq_sample_at(model, 53, flags_of(.relock(1), .sum(90), .past(40)));
    expect_equal("no probe when disarmed", model.probe_taken, 0);
    expect_equal("relock entry after a return", model.relock_entry, 1);
    seq_idle_until(model, 60);
    expect_equal("no follow-on after a return", model.follow_entry, 0);

    // Disarming the sequencer disarms the follow-on
    model = follow_model();
    seq_idle_until(model, 36, 1'b0);
    expect_equal("disarmed while not armed", model.follow_armed, 0);

    // A STEP ended by its entering size arms nothing: (64 * 5 + 32) >>> 6 = 5
    model = new();
    model.cfg = plain_fast_cfg();
    seq_sample_at(model, 5, flags_of(.step(1), .sum(15), .past(10)));
    while (model.mode == MODE_STEP || model.clock < 7) model.tick(1'b1, 1'b0, no_flags());
    expect_equal("short STEP exit", model.exit_reason, EXIT_SIZE);
    expect_equal("short STEP arms nothing", model.follow_armed, 0);

    // The margin follows the populated count: at N = 4, Gm = 12 x 64 >> 5 = 24
    model = follow_model();
    model.populated = 4;
    seq_sample_at(model, 37, flags_of(.relock(1), .sum(31), .past(40)));
    seq_idle_until(model, 41);
    expect_mode(model, "probe at N = 4 under the margin", MODE_LINEAR);
    seq_sample_at(model, 53, flags_of(.relock(1), .sum(37), .past(40)));
    seq_idle_until(model, 57);
    expect_mode(model, "probe at N = 4 over the margin", MODE_STEP);
  endtask

  // A RELEASE from clock 10 ends on its return in clock 26, so the STEP
  // lockout covers clocks 27 to 218
  function automatic fast_seq_model step_lockout_model();
    fast_seq_model model;

    model = new();
    model.cfg = plain_fast_cfg();
    seq_sample_at(model, 10, flags_of(.release_event(1), .step_return(1)));
    expect_mode(model, "release entry", MODE_RELEASE);
    seq_sample_at(model, 26, flags_of(.release_return(1), .step_return(1)));
    expect_mode(model, "release return", MODE_LINEAR);
    expect_equal("step lockout", model.lockout_step, 1);
    return model;
  endfunction

  task automatic test_fast_seq_deferred();
    fast_seq_model model;

    // A step confirmed late in the STEP lockout starts STEP at the first
    // sample after it, here at clock 226 with (64 x 30 + 32) >>> 6 = 30
    model = step_lockout_model();
    seq_sample_at(model, 210, flags_of(.step(1), .sum(25), .past(5)));
    expect_mode(model, "step in the lockout", MODE_LINEAR);
    expect_equal("step counted", model.step_count, 1);
    expect_equal("step deferred", model.deferred_step, 1);
    seq_sample_at(model, 218, flags_of(.sum(30), .past(5)));
    expect_mode(model, "sample in the last lockout clock", MODE_LINEAR);
    expect_equal("still deferred", model.deferred_step, 1);
    seq_idle_until(model, 219);
    expect_equal("lockout over", model.lockout(), 0);
    seq_idle_until(model, 224);
    expect_mode(model, "no entry without a sample", MODE_LINEAR);
    seq_sample_at(model, 226, flags_of(.sum(40), .past(10), .slope(5)));
    expect_mode(model, "deferred entry", MODE_STEP);
    expect_equal("deferred entry flag", model.deferred_entry, 1);
    expect_equal("deferred entry not counted", model.step_count, 1);
    expect_equal("deferred entry reference", model.sum_ref, 10);
    expect_equal("deferred entry slope reference", model.slope_ref, 5);
    expect_equal("deferred entry size", model.last_size, 30);
    expect_equal("deferred step cleared by its entry", model.deferred_step, 0);
    expect_equal("block set by the entry", model.reentry_block, 1);

    // A return clears it, in the lockout or after it
    model = step_lockout_model();
    seq_sample_at(model, 210, flags_of(.step(1)));
    seq_sample_at(model, 226, flags_of(.step_return(1)));
    expect_mode(model, "return after the lockout", MODE_LINEAR);
    expect_equal("deferred step cleared by a return", model.deferred_step, 0);
    seq_sample_at(model, 242, flags_of(.sum(40), .past(10)));
    expect_mode(model, "no entry after the return", MODE_LINEAR);

    // A step sample that also returns never sets it
    model = step_lockout_model();
    seq_sample_at(model, 210, flags_of(.step(1), .step_return(1)));
    expect_equal("no deferred step with a return", model.deferred_step, 0);

    // Disarming clears it
    model = step_lockout_model();
    seq_sample_at(model, 210, flags_of(.step(1)));
    seq_idle_until(model, 215);
    model.tick(1'b0, 1'b0, no_flags());
    expect_equal("deferred step cleared while not active", model.deferred_step, 0);
    seq_sample_at(model, 226, flags_of(.sum(40), .past(10)));
    expect_mode(model, "no entry after disarming", MODE_LINEAR);

    // A relock sample in the lockout starts STEP at once and clears it
    model = step_lockout_model();
    seq_sample_at(model, 194, flags_of(.step(1)));
    seq_sample_at(model, 210, flags_of(.relock(1), .sum(60), .past(20)));
    expect_mode(model, "relock after a deferred step", MODE_STEP);
    expect_equal("relock entry flag", model.relock_entry, 1);
    expect_equal("deferred step cleared by the relock entry", model.deferred_step, 0);

    // A release after the lockout does not win over the deferred step
    model = step_lockout_model();
    seq_sample_at(model, 210, flags_of(.step(1)));
    seq_sample_at(model, 226, flags_of(.release_event(1), .sum(40), .past(10)));
    expect_mode(model, "deferred step before a release", MODE_STEP);

    // A release in the STEP lockout ends it
    model = step_lockout_model();
    seq_sample_at(model, 194, flags_of(.step(1)));
    seq_sample_at(model, 210, flags_of(.release_event(1)));
    expect_mode(model, "release in the STEP lockout", MODE_RELEASE);
    expect_equal("deferred step cleared by the release entry", model.deferred_step, 0);

    // In a RELEASE lockout a relock sample starts STEP. The STEP of
    // follow_model() ends by its size in clock 33, and a return at 37
    // clears the block.
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.step_return(1)));
    expect_equal("release lockout", model.lockout() && !model.lockout_step, 1);
    seq_sample_at(model, 53, flags_of(.relock(1), .sum(60), .past(20)));
    expect_mode(model, "relock in the RELEASE lockout", MODE_STEP);
    expect_equal("relock entry in the RELEASE lockout", model.relock_entry, 1);
    expect_equal("relock entry not counted", model.step_count, 1);

    // Outside a lockout a relock sample alone is ignored
    model = follow_model();
    seq_sample_at(model, 37, flags_of(.step_return(1)));
    seq_idle_until(model, 230);
    expect_equal("lockout over", model.lockout(), 0);
    seq_sample_at(model, 230, flags_of(.relock(1), .sum(60), .past(20)));
    expect_mode(model, "relock outside a lockout", MODE_LINEAR);
  endtask

  task automatic test_fast_seq_populated();
    fast_seq_model model;
    longint        entry;
    int            sizes[16];

    model = new();
    expect_equal("populated count after new", model.populated, 8);

    // jump 20 and g_ref 20 at the reset gains 21 and 14, for every N
    // N = 4: F 64, Gs 42, Gg 28, (840 + 560 + 32) >>> 6 = 22
    // N = 3: F 85, Gs 55, Gg 37, (1100 + 740 + 32) >>> 6 = 29
    // N = 8 and above: 21 and 14, (420 + 280 + 32) >>> 6 = 11
    // N = 0 and 1: F 256, Gs 168, Gg 112, (3360 + 2240 + 32) >>> 6 = 88
    sizes = '{88, 88, 44, 29, 22, 17, 14, 13, 11, 11, 11, 11, 11, 11, 11, 11};
    for (int n = 0; n < 16; n++) begin
      model.reset();
      model.cfg = plain_fast_cfg();
      model.cfg.step_gain = 8'd21;
      model.cfg.slope_gain = 8'd14;
      model.populated = n;
      seq_sample_at(model, 5, flags_of(.step(1), .sum(30), .past(10), .slope(20)));
      expect_equal($sformatf("entry size at N = %0d", n), model.last_size, sizes[n]);
    end

    // Largest scaled gain, 255 x 256 >> 5 = 2040: (20400 + 32) >>> 6 = 319, clamped to 96
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.step_gain = 8'd255;
    model.populated = 1;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(10), .past(0)));
    expect_equal("largest scaled gain", model.last_size, 319);
    seq_idle_until(model, 9);
    expect_equal("largest size clamped", model.length, 96);

    // N is read in the decision clock of each sample. Entry at N = 4 sizes 22,
    // a change to 8 before the length lands does not resize it, and the second
    // sample at N = 2 (Gs 84, Gg 56) sizes (840 + 1120 + 32) >>> 6 = 31.
    model.reset();
    model.cfg = plain_fast_cfg();
    model.cfg.step_gain = 8'd21;
    model.cfg.slope_gain = 8'd14;
    model.populated = 4;
    seq_sample_at(model, 5, flags_of(.step(1), .sum(30), .past(10), .slope(20)));
    entry = model.clock;
    model.populated = 8;
    seq_idle_until(model, 9);
    expect_equal("entry length at N = 4", model.length, 22);
    model.populated = 2;
    seq_sample_at(model, 21, flags_of(.sum(20), .past(999), .slope(999)));
    expect_equal("second size at N = 2", model.last_size, 31);
    model.populated = 8;
    while (model.mode == MODE_STEP) model.tick(1'b1, 1'b0, no_flags());
    expect_equal("STEP clocks at N = 2", model.clock - entry, 31);
    expect_equal("ended by its size", model.exit_reason, EXIT_SIZE);
  endtask

  // Phase manager floor
  function automatic bvr_balance_model_pkg::phase_in_t phase_idle();
    bvr_balance_model_pkg::phase_in_t in;

    in.cfg = CfgDefault.phase;
    in.cfg.dwell_cycles = 16'd1000;
    in.populated = NumPhases;
    in.state = SEQ_ON;
    in.cycle_start = 1'b0;
    in.total_valid = 1'b0;
    in.total = 0;
    in.isense_valid = '0;
    foreach (in.isense[k]) in.isense[k] = 0;
    in.set_all = 1'b0;
    in.freeze = 1'b0;
    in.fast_enable = 1'b1;
    return in;
  endfunction

  // Ten idle clocks and a cycle start, returning the rule of the cycle start
  function automatic int phase_cycle(bvr_balance_model_pkg::phase_mgr_model model,
                                     bvr_balance_model_pkg::phase_in_t in);
    in.cycle_start = 1'b0;
    repeat (10) model.tick(in);
    in.cycle_start = 1'b1;
    model.tick(in);
    return model.rule;
  endfunction

  task automatic test_phase_floor();
    bvr_balance_model_pkg::phase_mgr_model model;
    bvr_balance_model_pkg::phase_in_t in;

    model = new();
    expect_equal("floor at reset", CfgDefault.phase.min_active, 1);

    // A floor written above N raises N by one per cycle start, with no
    // dwell and no load, and stops at the floor
    in = phase_idle();
    model.n = 2;
    expect_equal("floor 1 at N = 2", phase_cycle(model, in), 9);
    in.cfg.min_active = 4'd4;
    expect_equal("first add to the floor", phase_cycle(model, in), 6);
    expect_equal("N after the first add", model.n, 3);
    expect_equal("dwell restarted", model.dwell, 0);
    expect_equal("second add to the floor", phase_cycle(model, in), 6);
    expect_equal("N at the floor", model.n, 4);
    expect_equal("held at the floor", phase_cycle(model, in), 9);
    expect_equal("N held at the floor", model.n, 4);

    // At the default floor a drop takes N from 2 to 1 and no further
    model = new();
    in = phase_idle();
    in.cfg.dwell_cycles = 16'd1;
    in.cfg.drop_timeout_cycles = 8'd1;
    model.n = 2;
    expect_equal("drop from 2 starts", phase_cycle(model, in), 8);
    expect_equal("phase leaves", phase_cycle(model, in), 7);
    expect_equal("one phase", model.n, 1);
    expect_equal("no drop below the floor", phase_cycle(model, in), 9);
    expect_equal("still one phase", model.n, 1);

    // From one phase a predicted total above add_level (96) adds the second.
    // A first strobe of 60 gives A = 60 + 2 x 52 = 164, so M = 2.
    in.isense_valid = 8'b0000_0001;
    in.isense[0] = 60;
    model.tick(in);
    in.isense_valid = '0;
    model.tick(in);
    model.tick(in);
    expect_equal("one phase until A shows", model.n, 1);
    model.tick(in);
    expect_equal("add from one phase", model.rule, 6);
    expect_equal("two phases", model.n, 2);

    // A drop in progress is cancelled once the floor reaches N
    model = new();
    in = phase_idle();
    in.cfg.dwell_cycles = 16'd1;
    model.n = 3;
    expect_equal("drop from 3 starts", phase_cycle(model, in), 8);
    in.cfg.min_active = 4'd3;
    expect_equal("drop cancelled at the floor", phase_cycle(model, in), 5);
    expect_equal("N kept", model.n, 3);
    expect_equal("dropping cleared", model.dropping, 0);

    // A floor above the populated count acts as the populated count
    model = new();
    in = phase_idle();
    in.populated = 5;
    in.cfg.min_active = 4'd8;
    model.n = 4;
    expect_equal("add towards P", phase_cycle(model, in), 6);
    expect_equal("N at P", model.n, 5);
    expect_equal("held at P", phase_cycle(model, in), 9);
  endtask

  // Predicted add: phase 0 sampled at 112 after 30 gives r = 82, E = 74 and
  // A = 260, so M = 3 at add_level 96, and N is 3 from four clocks after the
  // strobe clock, in no particular carrier position
  task automatic test_phase_predict();
    bvr_balance_model_pkg::phase_mgr_model model;
    bvr_balance_model_pkg::phase_in_t in;

    model = new();
    in = phase_idle();
    model.n = 1;
    in.isense_valid = 8'b0000_0001;
    in.isense[0] = 30;
    model.tick(in);
    in.isense_valid = '0;
    repeat (10) model.tick(in);
    expect_equal("A of a first sample of 30", model.predicted, 74);
    expect_equal("no add at A = 74", model.n, 1);

    in.isense_valid = 8'b0000_0001;
    in.isense[0] = 112;
    model.tick(in);
    in.isense_valid = '0;
    model.tick(in);
    model.tick(in);
    expect_equal("still one phase", model.n, 1);
    model.tick(in);
    expect_equal("predicted total", model.predicted, 260);
    expect_equal("add outside a cycle start", model.rule, 6);
    expect_equal("three phases", model.n, 3);

    // The added phases hold 0 until they are sampled, so A falls by 8 per phase
    repeat (3) model.tick(in);
    expect_equal("A at three phases", model.predicted, 112 + 2 * (74 - 16));
    expect_equal("no second add", model.n, 3);

    // Outside ON the codes clear and A follows at 0
    in.state = SEQ_SOFT_STOP;
    repeat (4) model.tick(in);
    expect_equal("A outside ON", model.predicted, 0);

    // A drop in progress is cancelled by A in any clock
    model = new();
    in = phase_idle();
    model.n = 2;
    model.dropping = 1'b1;
    in.isense_valid = 8'b0000_0011;
    in.isense[0] = 100;
    in.isense[1] = 100;
    model.tick(in);
    in.isense_valid = '0;
    model.tick(in);
    model.tick(in);
    expect_equal("drop still on", model.dropping, 1);
    model.tick(in);
    expect_equal("drop cancelled by A", model.rule, 5);
    expect_equal("N kept", model.n, 2);
  endtask

  // Demand add: at VID 970 with kff 27962 F = 413, so D needs y >> 8 above 669.
  // From y = 669 x 256 a strobe of 673 in clock 0 gives y = 670 x 256 from
  // clock 1, D shows in clock 3 and every populated phase is active from
  // clock 4.
  task automatic test_phase_demand();
    bvr_balance_model_pkg::phase_mgr_model model;
    bvr_balance_model_pkg::phase_in_t in;

    // Filter steps, floored
    model = new();
    in = phase_idle();
    in.duty_valid = 1'b1;
    in.duty = 100;
    model.tick(in);
    expect_equal("filter after a strobe of 100", model.duty_filter, 6400);
    in.duty = 0;
    model.tick(in);
    expect_equal("filter after a strobe of 0", model.duty_filter, 4800);
    in.duty = 1;
    model.tick(in);
    expect_equal("filter after a strobe of 1", model.duty_filter, 3664);
    in.duty_valid = 1'b0;
    in.state = SEQ_OFF;
    model.tick(in);
    expect_equal("filter held between strobes", model.duty_filter, 3664);

    model = new();
    in = phase_idle();
    in.vref = 970;
    in.kff = 27962;
    model.n = 1;
    model.duty_filter = 669 * 256;
    repeat (4) model.tick(in);
    expect_equal("no demand at G = 256", model.demand, 0);
    expect_equal("one phase at G = 256", model.n, 1);

    in.duty_valid = 1'b1;
    in.duty = 673;
    model.tick(in);
    in.duty_valid = 1'b0;
    expect_equal("filter at 670", model.duty_filter, 670 * 256);
    model.tick(in);
    model.tick(in);
    expect_equal("demand not yet at the rules", model.demand, 0);
    expect_equal("one phase before the demand shows", model.n, 1);
    model.tick(in);
    expect_equal("demand at G = 257", model.demand, 1);
    expect_equal("demand adds", model.rule, 6);
    expect_equal("every populated phase", model.n, NumPhases);

    // The demand follows the reference through F: at VID 980 F is 418 and at
    // 979 it is 417. The fall to 979 in clock 3 holds the demand off until
    // the fall count is back at 0 in clock 4099, so N rises from clock 4102.
    model = new();
    in = phase_idle();
    in.vref = 980;
    in.kff = 27962;
    in.populated = 6;
    model.n = 2;
    model.duty_filter = 674 * 256;
    repeat (3) model.tick(in);
    expect_equal("no demand at G = 256 with VID 980", model.n, 2);
    in.vref = 979;
    model.tick(in);
    expect_equal("fall count set", model.fall_hold, 4095);
    repeat (4097) model.tick(in);
    expect_equal("fall count run out", model.fall_hold, 0);
    expect_equal("no demand while the fall holds it", model.n, 2);
    model.tick(in);
    expect_equal("demand after the fall adds to P", model.n, 6);

    // Fast mode off holds the demand off
    model = new();
    in = phase_idle();
    in.vref = 970;
    in.kff = 27962;
    in.fast_enable = 1'b0;
    model.n = 1;
    model.duty_filter = 670 * 256;
    repeat (10) model.tick(in);
    expect_equal("no demand with fast mode off", model.n, 1);
    in.fast_enable = 1'b1;
    repeat (2) model.tick(in);
    expect_equal("fast mode on, demand not yet at the rules", model.n, 1);
    model.tick(in);
    expect_equal("demand with fast mode on", model.n, NumPhases);

    // A drop in progress is cancelled by the demand
    model = new();
    in = phase_idle();
    in.vref = 970;
    in.kff = 27962;
    model.n = 3;
    model.dropping = 1'b1;
    model.duty_filter = 670 * 256;
    model.tick(in);
    model.tick(in);
    expect_equal("drop still on", model.dropping, 1);
    model.tick(in);
    expect_equal("drop cancelled by the demand", model.rule, 5);
    expect_equal("N kept", model.n, 3);
    expect_equal("dropping cleared", model.dropping, 0);
  endtask

  // Current balance
  function automatic bvr_balance_model_pkg::balance_in_t balance_idle(int n);
    bvr_balance_model_pkg::balance_in_t in;

    in.cfg = CfgDefault.balance;
    in.state = SEQ_ON;
    in.cycle_start = 1'b0;
    in.n = n;
    in.dropping = 1'b0;
    in.fast = 1'b0;
    in.isense_valid = '0;
    foreach (in.isense[k]) in.isense[k] = 0;
    in.driven = '1;
    return in;
  endfunction

  function automatic void balance_until(bvr_balance_model_pkg::balance_model model, longint clock,
                                        bvr_balance_model_pkg::balance_in_t in);
    while (model.now < clock) model.tick(in);
  endfunction

  // Pass at N = 2, g = 10 with codes 10 and 20: S = 30, W = 16, e = 240 - 160 = 80
  // and -80, m = 0, h = 5, so the increments are 2560 and -2560. A pass in
  // clock t is written in clock t + 18, and a clear of every trim in between
  // cancels it.
  task automatic test_balance_pass_clear();
    bvr_balance_model_pkg::balance_model model;
    bvr_balance_model_pkg::balance_in_t in;

    model = new();
    model.previous_n = 2;
    in = balance_idle(2);
    in.isense_valid = 8'b0000_0011;
    in.isense[0] = 10;
    in.isense[1] = 20;
    in.cycle_start = 1'b1;
    model.tick(in);
    expect_equal("first pass taken", model.passes_done, 1);
    in = balance_idle(2);
    balance_until(model, 18, in);
    expect_equal("not written before clock 18", model.acc[0], 0);
    model.tick(in);
    expect_equal("phase 0 after the first pass", model.acc[0], 2560);
    expect_equal("phase 1 after the first pass", model.acc[1], -2560);
    expect_equal("phase 2 untouched", model.acc[2], 0);

    // Second pass in clock 40, enable low in clock 43 only
    balance_until(model, 40, in);
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 43, in);
    in.cfg.enable = 1'b0;
    model.tick(in);
    in.cfg.enable = 1'b1;
    expect_equal("cleared in clock 43", model.acc[0], 0);
    balance_until(model, 60, in);
    expect_equal("phase 0 after a clear in mid-pass", model.acc[0], 0);
    expect_equal("phase 1 after a clear in mid-pass", model.acc[1], 0);

    // Third pass in clock 80 starts from the cleared trims
    balance_until(model, 80, in);
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 99, in);
    expect_equal("phase 0 after the third pass", model.acc[0], 2560);
    expect_equal("phase 1 after the third pass", model.acc[1], -2560);
    expect_equal("trim rounds to 0", model.trims[0], 0);

    // No pass starts in STEP or RELEASE, and the trims hold
    balance_until(model, 120, in);
    in.cycle_start = 1'b1;
    in.fast = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    in.fast = 1'b0;
    expect_equal("no pass in a fast mode", model.passes_done, 3);
    balance_until(model, 160, in);
    expect_equal("phase 0 held through a fast mode", model.acc[0], 2560);

    // A pass in LINEAR goes on when a fast mode begins after its cycle start
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    expect_equal("pass before a fast mode", model.passes_done, 4);
    in.fast = 1'b1;
    balance_until(model, 179, in);
    expect_equal("pass written in a fast mode", model.acc[0], 5120);
  endtask

  // Share term: at N = 2 with I_0 = 240 and I_1 = 0 every pass after a cycle
  // without a fast mode writes q_0 = -240 and q_1 = 240, and the pass after a
  // cycle with one writes 0
  task automatic test_balance_share();
    bvr_balance_model_pkg::balance_model model;
    bvr_balance_model_pkg::balance_in_t in;

    model = new();
    model.previous_n = 1;
    in = balance_idle(2);
    in.isense_valid = 8'b0000_0011;
    in.isense[0] = 240;
    in.isense[1] = 0;
    model.tick(in);
    in.isense_valid = '0;

    for (int pass = 0; pass < 40; pass++) begin
      longint start = 1 + 40 * pass;
      balance_until(model, start, in);
      in.cycle_start = 1'b1;
      model.tick(in);
      in.cycle_start = 1'b0;
      balance_until(model, start + 19, in);
      expect_equal($sformatf("share of phase 0, pass %0d", pass), model.share[0], -240);
      expect_equal($sformatf("share of phase 1, pass %0d", pass), model.share[1], 240);
      if (pass == 0) begin
        model.tick(in);
        expect_equal("trim of phase 0 with its share", model.trims[0],
                     int'((model.acc[0] + (longint'(1) <<< 21)) >>> 22) - 240);
      end
    end

    // One clock of a fast mode in the cycle before a pass, here its last clock
    balance_until(model, 1639, in);
    in.fast = 1'b1;
    model.tick(in);
    in.fast = 1'b0;
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 1660, in);
    expect_equal("no share after a fast mode", model.share[0], 0);
    balance_until(model, 1681, in);
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 1701, in);
    expect_equal("share again after a clean cycle", model.share[0], -240);

    // While dropping a pass writes 0
    model = new();
    model.previous_n = 1;
    in = balance_idle(2);
    in.isense_valid = 8'b0000_0011;
    in.isense[0] = 240;
    model.tick(in);
    in.isense_valid = '0;
    in.dropping = 1'b1;
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 21, in);
    expect_equal("no share while dropping", model.share[0], 0);

    // A clear by the state clears the share
    in.dropping = 1'b0;
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 41, in);
    expect_equal("share written", model.share[1], 240);
    in.state = SEQ_FAULT;
    model.tick(in);
    expect_equal("share cleared with the accumulators", model.share[1], 0);

    // The largest term: at N = 8 with one phase at 255 and the rest at 0,
    // q_0 = -446. The running sums -1785, -1530, ... round to -446, -382,
    // -319, -255, -191, -127, -64 and 0, so the others get 64 or 63.
    model = new();
    model.previous_n = 7;
    in = balance_idle(8);
    in.isense_valid = '1;
    in.isense[0] = 255;
    model.tick(in);
    in.isense_valid = '0;
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 20, in);
    expect_equal("largest share at eight phases", model.share[0], -446);
    for (int k = 1; k < NumPhases; k++)
      expect_equal($sformatf("share of phase %0d at eight phases", k), model.share[k],
                   (k == 2 || k == 6) ? 63 : 64);
  endtask

  // Every trim is cleared at a count change, and a pass in flight is dropped.
  // At N = 3 with codes 10, 20 and 30: S = 60, W = 24, e = 240, 0 and -240,
  // so the increments are 7680, 0 and -7680.
  task automatic test_balance_count_change();
    bvr_balance_model_pkg::balance_model model;
    bvr_balance_model_pkg::balance_in_t in;

    model = new();
    expect_equal("previous count after reset", model.previous_n, 8);
    in = balance_idle(2);
    in.isense_valid = 8'b0000_0111;
    in.isense[0] = 10;
    in.isense[1] = 20;
    in.isense[2] = 30;
    model.tick(in);
    in.isense_valid = '0;

    // Pass at N = 2 in clock 1, written in clock 19
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 20, in);
    expect_equal("phase 0 at N = 2", model.acc[0], 2560);

    // N = 3 in clock 22 clears every accumulator
    balance_until(model, 22, in);
    in.n = 3;
    model.tick(in);
    expect_equal("phase 0 cleared by the count change", model.acc[0], 0);
    expect_equal("phase 1 cleared by the count change", model.acc[1], 0);
    expect_equal("leave weight back at 8", model.weight, 8);

    // Pass at N = 3 in clock 40
    balance_until(model, 40, in);
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    balance_until(model, 59, in);
    expect_equal("phase 0 at N = 3", model.acc[0], 7680);
    expect_equal("phase 1 at N = 3", model.acc[1], 0);
    expect_equal("phase 2 at N = 3", model.acc[2], -7680);

    // The pass of clock 40 also wrote the share terms. The running sums of 60 - 3 I are 30, 30
    // and 0, which round to 20, 20 and 0 after the factor 10923 / 2^14, so q is 20, 0 and -20.
    expect_equal("share of phase 0 at N = 3", model.share[0], 20);
    expect_equal("share of phase 1 at N = 3", model.share[1], 0);
    expect_equal("share of phase 2 at N = 3", model.share[2], -20);

    // Pass in clock 70, count change in clock 73: nothing is written in clock 88
    balance_until(model, 70, in);
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    expect_equal("pass in clock 70 taken", model.passes_done, 3);
    balance_until(model, 73, in);
    in.n = 2;
    model.tick(in);
    balance_until(model, 90, in);
    expect_equal("cancelled pass, phase 0", model.acc[0], 0);
    expect_equal("cancelled pass, phase 1", model.acc[1], 0);

    expect_equal("share cleared by the fall to 2", model.share[0], 0);

    // No pass starts in a count-change clock
    in.n = 3;
    in.cycle_start = 1'b1;
    model.tick(in);
    in.cycle_start = 1'b0;
    expect_equal("no pass in a count-change clock", model.passes_done, 3);
    balance_until(model, 110, in);
    expect_equal("nothing written after it", model.acc[0], 0);
  endtask

  // Load line at f = 0 and R = 64, so v = floor(S x 419432 / 2^17) and the
  // offset shows in clock s + 5
  function automatic int line_after(bvr_balance_model_pkg::load_line_model model,
                                    load_line_cfg_t cfg, int total, int hysteresis = 4);
    cfg.hysteresis = $bits(cfg.hysteresis)'(hysteresis);
    model.tick(1'b1, total, cfg);
    repeat (4) model.tick(1'b0, 0, cfg);
    return model.avp;
  endfunction

  task automatic test_load_line_hysteresis();
    bvr_balance_model_pkg::load_line_model model;
    load_line_cfg_t cfg;

    model = new();
    cfg = CfgDefault.load_line;
    cfg.enable = 1'b1;
    cfg.filter_shift = '0;
    cfg.resistance = 64;
    cfg.hysteresis = 4'd4;

    // S = 800: q = 6400 x 52429 = 335545600, v = 2560, c = 2568 >> 4 = 160
    model.tick(1'b1, 800, cfg);
    repeat (3) model.tick(1'b0, 0, cfg);
    expect_equal("offset not yet out in s + 4", model.avp, 0);
    model.tick(1'b0, 0, cfg);
    expect_equal("100 A at 1 mOhm", model.avp, 160);
    expect_equal("v of 100 A", model.last_fine, 2560);

    // 801 gives v 2563 and 804 gives 2572, within 8 + 4 of 2560
    expect_equal("S = 801 held", line_after(model, cfg, 801), 160);
    expect_equal("v of 801", model.last_fine, 2563);
    expect_equal("S = 804 held", line_after(model, cfg, 804), 160);
    expect_equal("v of 804", model.last_fine, 2572);

    // 805 gives 2576, 16 away, so c = 2584 >> 4 = 161
    expect_equal("S = 805 moves", line_after(model, cfg, 805), 161);

    // Back to 800 is 16 below 2576, so c = 160 again
    expect_equal("S = 800 moves back", line_after(model, cfg, 800), 160);

    // 806 gives v 2579, 19 away: held at h = 15, moved to 161 at h = 4
    expect_equal("S = 806 held at h = 15", line_after(model, cfg, 806, 15), 160);
    expect_equal("v of 806", model.last_fine, 2579);
    expect_equal("S = 806 moved at h = 4", line_after(model, cfg, 806), 161);

    // Enable low loads 0, and small offsets then stay at 0: S = 4 is v 12, S = 5 is v 16
    cfg.enable = 1'b0;
    model.tick(1'b0, 0, cfg);
    expect_equal("enable low", model.avp, 0);
    cfg.enable = 1'b1;
    expect_equal("S = 4 after enable", line_after(model, cfg, 4), 0);
    expect_equal("v of 4", model.last_fine, 12);
    expect_equal("S = 5 after enable", line_after(model, cfg, 5), 1);

    // Largest: S = 2040 at R = 255 gives v above 8176, so c = 8184 >> 4 = 511
    cfg.resistance = 255;
    expect_equal("largest offset", line_after(model, cfg, 2040), 511);
    expect_equal("v clamped", model.last_fine, 8176);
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
  bit                      inject_detector;
  longint                  injected_at;

  // Detector and sequencer side of the stand-in
  logic                    fast_armed;
  logic                    fast_d_valid;
  logic signed [DetectW-1:0] fast_d;
  logic                    fast_sample_valid;
  logic                    fast_step;
  logic                    fast_release;
  logic                    fast_relock;
  logic                    fast_step_return;
  logic                    fast_release_return;
  logic signed [     14:0] fast_sum;
  logic signed [     14:0] fast_past;
  logic signed [     15:0] fast_slope;
  logic                    fast_filled;
  fast_mode_e              fast_mode;
  logic                    fast_hold;
  logic                    fast_lockout;
  logic        [     15:0] fast_step_count;
  logic        [     15:0] fast_release_count;

  // Bus lines of the register traffic, driven clock by clock
  logic                    bus_scl = 1'b1;
  logic                    bus_sda = 1'b1;
  logic                    bus_scl_oe = 1'b0;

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
      .duty_i      (duty),
      .cycle_start_i (1'b0),
      .active_count_i(phase_count_t'(NumPhases)),
      .scl_i       (bus_scl),
      .sda_i       (bus_sda),
      .scl_oe_i    (bus_scl_oe),
      .i2c_addr_i  (BusAddress),

      .detect_cfg_i           (CfgDefault.detect),
      .fast_cfg_i             (CfgDefault.fast),
      .populated_i            (phase_count_t'(NumPhases)),
      .armed_i                (fast_armed),
      .d_valid_i              (fast_d_valid),
      .d_i                    (fast_d),
      .sample_valid_i         (fast_sample_valid),
      .sample_step_i          (fast_step),
      .sample_release_i       (fast_release),
      .sample_relock_i        (fast_relock),
      .sample_step_return_i   (fast_step_return),
      .sample_release_return_i(fast_release_return),
      .sample_sum_i           (fast_sum),
      .sample_past_i          (fast_past),
      .sample_slope_i         (fast_slope),
      .status_d_i             (fast_d),
      .status_filled_i        (fast_filled),
      .mode_i                 (fast_mode),
      .fast_hold_i            (fast_hold),
      .lockout_i              (fast_lockout),
      .step_count_i           (fast_step_count),
      .release_count_i        (fast_release_count)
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
    longint    handback;
    longint    derivative;
    longint    x_last;
    longint    u_last;
    bit        held_last;
    bit        start_due;
    bit        bank_last;

    function new();
      reset_settings();
      clear();
    endfunction

    // The register file returns both banks and the limits with the pin reset
    function void reset_settings();
      coef[0] = PidCoefDefault;
      coef[1] = PidCoefDefault;
      cfg = CfgDefault.comp;
    endfunction

    function void write(reg_addr_t addr, reg_data_t data);
      case (addr)
        AddrCompUMin: cfg.u_min = data[12:0];
        AddrCompUMax: cfg.u_max = data[12:0];
        AddrCompKff:  cfg.kff = data;
        AddrCoef0Kp, AddrCoef1Kp: coef[addr >= AddrCoef1Kp].kp = data;
        AddrCoef0Ki, AddrCoef1Ki: coef[addr >= AddrCoef1Kp].ki = data;
        AddrCoef0Kd, AddrCoef1Kd: coef[addr >= AddrCoef1Kp].kd = data;
        AddrCoef0Kf, AddrCoef1Kf: coef[addr >= AddrCoef1Kp].kf = data;
        default: ;
      endcase
    endfunction

    function void clear();
      integral = 0;
      handback = 0;
      derivative = 0;
      x_last = 0;
      u_last = 0;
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
      longint drained;
      longint total;
      longint target;
      longint preload;
      longint u;

      if (!in.run) begin
        integral = 0;
        handback = 0;
        derivative = 0;
        x_last = x;
        u = 0;
        held_last = 1'b0;
        start_due = 1'b1;
      end else if (in.hold) begin
        u = limit(floor_div(limit(integral - handback + (proportional > 0 ? proportional : 0),
                                  -1073741824, 1073741823), 65536), low, high);
        held_last = 1'b1;
        start_due = 1'b0;
      end else if (held_last || in.hold_seen || start_due || in.bank != bank_last) begin
        if (held_last || in.hold_seen) begin
          target = limit(u_last, low, high);
          preload = limit(target * 65536 - proportional, -1073741824, 1073741823);
          handback = limit(preload - integral + handback, -1073741824, 1073741823);
        end else if (start_due) begin
          target = limit((longint'(in.vref) * longint'(cfg.kff)) / 65536, low, high);
          preload = limit(target * 65536 - proportional, -1073741824, 1073741823);
          handback = 0;
        end else begin
          // Swap keeps the hand-back
          target = limit(u_last, low, high);
          preload = limit(target * 65536 - proportional, -1073741824, 1073741823);
        end
        integral = preload;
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
        drained = floor_div(handback, 4);
        if ((floor_div(integral - handback, 65536) > high && drained < 0) ||
            (floor_div(integral - handback, 65536) < low && drained > 0)) begin
          drained = 0;
          handback = 0;
        end
        next_integral = limit(integral - drained + increment, -1073741824, 1073741823);
        total = floor_div(proportional + next_integral + next_derivative * 4096, 65536);
        if ((total > high && increment > 0) || (total < low && increment < 0)) begin
          next_integral = limit(integral - drained, -1073741824, 1073741823);
        end
        handback -= drained;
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
      if (standin_comp != null) begin
        standin_comp.clear();
        standin_comp.reset_settings();
      end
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

  // The detector and sequencer of the stand-in are a second copy of the
  // models. They check the scoreboard's latencies, reset handling and
  // reporting, not the arithmetic, which the unit testbenches check
  // against the design.
  detector_model standin_detector;
  fast_seq_model standin_seq;

  always @(posedge clk or negedge standin_rst_n) begin
    if (!standin_rst_n) begin
      fast_d_valid <= 1'b0;
      fast_d <= '0;
      fast_filled <= 1'b0;
      fast_sample_valid <= 1'b0;
      {fast_step, fast_release, fast_relock, fast_step_return, fast_release_return} <= '0;
      fast_sum <= '0;
      fast_past <= '0;
      fast_slope <= '0;
      fast_mode <= MODE_LINEAR;
      fast_hold <= 1'b0;
      fast_lockout <= 1'b0;
      fast_step_count <= '0;
      fast_release_count <= '0;
      if (standin_detector != null) begin
        standin_detector.reset();
        standin_seq.reset();
      end
    end else if (standin_active) begin
      detect_flags_t flags;

      flags.step_event = fast_step;
      flags.release_event = fast_release;
      flags.relock = fast_relock;
      flags.step_return = fast_step_return;
      flags.release_return = fast_release_return;
      flags.sum = int'(fast_sum);
      flags.past = int'(fast_past);
      flags.slope = int'(fast_slope);
      standin_seq.tick(fast_armed, fast_sample_valid, flags);
      standin_detector.tick(raw_valid, int'(raw_data), int'(vref), fast_armed);

      fast_d_valid <= standin_detector.d_valid;
      fast_d <= DetectW'(standin_detector.d);
      fast_filled <= standin_detector.filled;
      fast_sample_valid <= standin_detector.sample_valid;
      fast_step <= standin_detector.sample.flags.step_event;
      fast_release <= standin_detector.sample.flags.release_event;
      fast_relock <= standin_detector.sample.flags.relock;
      fast_step_return <= standin_detector.sample.flags.step_return;
      fast_release_return <= standin_detector.sample.flags.release_return;
      fast_sum <= 15'(standin_detector.sample.flags.sum);
      fast_past <= 15'(standin_detector.sample.flags.past);
      fast_slope <= 16'(standin_detector.sample.flags.slope);
      fast_mode <= standin_seq.mode;
      fast_hold <= standin_seq.hold();
      fast_lockout <= standin_seq.lockout();
      fast_step_count <= 16'(standin_seq.step_count);
      fast_release_count <= 16'(standin_seq.release_count);

      // One d off by one, held for one clock only
      if (inject_detector && injected_at == 0 && cycles > 3000 && standin_detector.d_valid) begin
        fast_d <= DetectW'(standin_detector.d + 1);
        injected_at = cycles;
      end else if (inject_detector && injected_at != 0 && injected_at == cycles - 1) begin
        fast_d <= DetectW'(standin_detector.d);
      end
    end
  end

  // Arming toggles from the testbench's own random source, so the other
  // stimulus does not change
  always @(posedge clk) begin
    if (standin_active && random_below(700) == 0) fast_armed <= !fast_armed;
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

  // Limits, kff and bank 1 over the bus, with bank 0 active. The write to
  // bank 0 must be refused.
  task automatic write_settings();
    bus_wave wave;

    bank <= 1'b0;
    wave = new();
    wave.hold(BusConditionClocks, 1'b1, 1'b1);
    wave.write(AddrCompUMin, '{16'd50, 16'd1500, 16'd30000}, '{1'b1, 1'b1, 1'b1});
    wave.stop();
    wave.write(AddrCoef1Kp, '{HandCoef.kp, HandCoef.ki, HandCoef.kd, HandCoef.kf},
               '{1'b1, 1'b1, 1'b1, 1'b1});
    wave.stop();
    wave.write(AddrCoef0Kp, '{16'd1}, '{1'b0});
    wave.stop();
    play_wave(wave);
  endtask

  task automatic test_scoreboard();
    bit ok;

    standin_comp = new();
    standin_detector = new();
    standin_seq = new();
    fast_armed = 1'b1;
    err_valid = 1'b0;
    err_data = '0;
    run = 1'b1;
    hold = 1'b0;
    bank = 1'b0;
    vref = VrefW'(1280);
    standin_active = 1'b1;

    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A strobe in the first clock out of reset must be accepted
    repeat (2) @(posedge clk);
    err_valid <= 1'b1;
    err_data  <= ErrW'(-7);
    @(posedge clk);
    err_valid <= 1'b0;
    write_settings();
    drive_traffic(6000);

    // Reset in mid-traffic, which takes the settings back
    #0.5ns rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    drive_traffic(2000);
    write_settings();
    drive_traffic(2000);
    repeat (20) @(posedge clk);

    u_scoreboard.report(ok);
    if (inject || inject_detector) begin
      if (injected_at == 0) fail("no fault was injected");
      else if (ok) fail("scoreboard missed the injected error");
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
      expect_equal("register writes acknowledged", u_scoreboard.writes_accepted, 14);
      expect_equal("register writes refused", u_scoreboard.writes_refused, 2);
      if (u_scoreboard.d_compared < 500 || u_scoreboard.step_entries == 0 ||
          u_scoreboard.release_entries == 0) begin
        fail($sformatf(
             "too few detector comparisons or entries (d %0d, STEP %0d, RELEASE %0d)",
             u_scoreboard.d_compared,
             u_scoreboard.step_entries,
             u_scoreboard.release_entries
             ));
      end
    end
  endtask


  // Ripple canceller
  localparam int CancelPattern[8] = '{540, 552, 561, 548, 536, 528, 532, 536};

  // One strobe in a slot, ten clocks into it, after the clocks of the slot before
  function automatic int cancel_strobe(canceller_model model, int slot, int u, int active = 3,
                                       bit switching = 1'b1);
    for (int clock = 0; clock < 63; clock++) model.tick(switching, active, 0, 1'b0, 0);
    model.tick(switching, active, slot * 64 + 10, 1'b1, u);
    return model.u_out;
  endfunction

  // State with six slots at 256 x 100, slot 1 at 256 x 100 + d and slot 2 at
  // 256 x 100 + e, so 8 E_1 - F = 7 d - e, with the last strobe in slot 0
  function automatic void cancel_preset(canceller_model model, longint d, longint e);
    model.reset();
    foreach (model.estimate[i]) model.estimate[i] = 25600;
    model.estimate[1] += d;
    model.estimate[2] += e;
    model.sum = 0;
    foreach (model.estimate[i]) model.sum += model.estimate[i];
    model.previous_slot = 0;
    model.seeded = 1'b1;
    model.previous_active = 3;
  endfunction

  task automatic test_canceller();
    canceller_model model;
    int             seen;
    int             first_slot;
    longint         held[8];

    model = new();

    // Example of the specification, reseeded in slot 0 and in slot 5
    foreach (held[i]) held[i] = 0;
    for (int start = 0; start < 2; start++) begin
      first_slot = start == 0 ? 0 : 5;
      model.reset();
      seen = cancel_strobe(model, first_slot, CancelPattern[first_slot]);
      expect_equal("reseed passes u", seen, CancelPattern[first_slot]);
      expect_equal("reseed action", int'(model.action), int'(CANCEL_RESEED));
      expect_equal("reseed estimate", model.estimate[3], 256 * CancelPattern[first_slot]);
      expect_equal("reseed sum", model.sum, 2048 * CancelPattern[first_slot]);
      for (int strobe = first_slot + 1; strobe < first_slot + 8 * 200; strobe++) begin
        seen = cancel_strobe(model, strobe % 8, CancelPattern[strobe%8]);
        if (strobe >= first_slot + 8 * 120)
          expect_equal($sformatf("settled u' in slot %0d", strobe % 8), seen, 542);
        if (strobe >= first_slot + 8 * 120 && strobe % 8 == 2)
          expect_equal("settled correction of slot 2", model.correction, 19);
        if (strobe >= first_slot + 8 * 120 && strobe % 8 == 0)
          expect_equal("settled correction of slot 0", model.correction, -2);
      end
      for (int i = 0; i < 8; i++)
        if (model.estimate[i] - 256 * CancelPattern[i] > 8 ||
            256 * CancelPattern[i] - model.estimate[i] > 8)
          fail($sformatf("estimate %0d is %0d, not within 8 of %0d", i, model.estimate[i],
                         256 * CancelPattern[i]));
      expect_equal("range kept", model.range_ok, 1);
    end

    // Estimate update, 25600 - 6400 + 12800 below eight phases and 25600 - 1600 + 3200 at eight
    cancel_preset(model, 0, 0);
    seen = cancel_strobe(model, 1, 200);
    expect_equal("update of slot 1", model.estimate[1], 32000);
    expect_equal("sum after the update", model.sum, 8 * 25600 + 6400);
    expect_equal("flat estimates pass u", seen, 200);
    cancel_preset(model, 0, 0);
    model.previous_active = 8;
    seen = cancel_strobe(model, 1, 200, 8);
    expect_equal("update of slot 1 at eight phases", model.estimate[1], 27200);
    expect_equal("sum after the update at eight phases", model.sum, 8 * 25600 + 1600);

    // Rounding, halves upward
    cancel_preset(model, 0, 1024);
    void'(cancel_strobe(model, 1, 100));
    expect_equal("c at -1/2", model.correction, 0);
    cancel_preset(model, 0, 1025);
    void'(cancel_strobe(model, 1, 100));
    expect_equal("c just below -1/2", model.correction, -1);
    cancel_preset(model, 147, 5);
    void'(cancel_strobe(model, 1, 100));
    expect_equal("c at +1/2", model.correction, 1);
    cancel_preset(model, 147, 6);
    seen = cancel_strobe(model, 1, 100);
    expect_equal("c just below +1/2", model.correction, 0);
    expect_equal("u' with c = 0", seen, 100);

    // Clamps of c and of u'
    cancel_preset(model, 256 * 1200, 0);
    seen = cancel_strobe(model, 1, 100);
    expect_equal("c clamped at 1023", model.correction, 1023);
    expect_equal("u' saturated at 0", seen, 0);
    cancel_preset(model, -25600, 256 * 8000);
    seen = cancel_strobe(model, 1, 8000);
    expect_equal("c clamped at -1024", model.correction, -1024);
    expect_equal("u' saturated at 8191", seen, 8191);

    // Out of slot: uncorrected, but the slot still learns
    cancel_preset(model, 147, 5);
    seen = cancel_strobe(model, 2, 100);
    expect_equal("strobe out of slot", int'(model.action), int'(CANCEL_OUT_OF_SLOT));
    expect_equal("out of slot passes u", seen, 100);
    expect_equal("out of slot updates", model.estimate[2], 25605 - 6401 + 6400);
    seen = cancel_strobe(model, 3, 100);
    expect_equal("next slot corrected again", int'(model.action), int'(CANCEL_CORRECTED));

    // The slot learns from every engaged strobe, a held u of a fast mode included
    cancel_preset(model, 147, 5);
    foreach (held[i]) held[i] = model.estimate[i];
    seen = cancel_strobe(model, 1, 100);
    expect_equal("strobe corrected", seen, 99);
    expect_equal("slot 1 learns", model.estimate[1], held[1] - ((held[1] + 2) >> 2) + 6400);
    for (int i = 0; i < 8; i++)
      if (i != 1) expect_equal("other slots hold", model.estimate[i], held[i]);

    // Engaged from two phases on
    for (int active = 2; active <= 8; active++) begin
      cancel_preset(model, 147, 5);
      model.previous_active = active;
      seen = cancel_strobe(model, 1, 100, active);
      expect_equal($sformatf("engaged at N = %0d", active), model.correction, 1);
    end

    // Bypass at one phase and while not switching, estimates held
    cancel_preset(model, 147, 5);
    seen = cancel_strobe(model, 1, 100, 1);
    expect_equal("bypass at N = 1", seen, 100);
    expect_equal("bypass action", int'(model.action), int'(CANCEL_BYPASS));
    expect_equal("estimate held in bypass", model.estimate[1], 25600 + 147);
    expect_equal("bypass clears seeded", model.seeded, 0);
    seen = cancel_strobe(model, 2, 300);
    expect_equal("reseed after bypass", int'(model.action), int'(CANCEL_RESEED));
    expect_equal("reseed after bypass passes u", seen, 300);
    expect_equal("reseed after bypass, slot 5", model.estimate[5], 256 * 300);
    cancel_preset(model, 147, 5);
    seen = cancel_strobe(model, 1, 100, 3, 1'b0);
    expect_equal("bypass while stopped", seen, 100);

    // A count change between strobes reseeds, and so does one in the strobe clock
    cancel_preset(model, 147, 5);
    for (int clock = 0; clock < 30; clock++) model.tick(1'b1, 3, 0, 1'b0, 0);
    model.tick(1'b1, 5, 0, 1'b0, 0);
    seen = cancel_strobe(model, 1, 100, 5);
    expect_equal("reseed after 3 to 5", int'(model.action), int'(CANCEL_RESEED));
    cancel_preset(model, 147, 5);
    for (int clock = 0; clock < 63; clock++) model.tick(1'b1, 3, 0, 1'b0, 0);
    model.tick(1'b1, 7, 74, 1'b1, 100);
    expect_equal("reseed in the count-change clock", int'(model.action), int'(CANCEL_RESEED));
    expect_equal("slot taken from the carrier", model.slot, 1);
    seen = cancel_strobe(model, 2, 100, 7);
    expect_equal("corrected after the reseed", int'(model.action), int'(CANCEL_CORRECTED));
  endtask

  // Pair average at four phases
  localparam int PairExample[4] = '{1001, 1000, 1003, 998};
  localparam int PairExampleDuty[4] = '{1001, 1001, 1002, 1001};

  // One strobe after the 63 clocks before it, all with the same inputs
  function automatic int pair_strobe(pair_average_model model, int u, int active = 4,
                                     bit linear = 1'b1, bit switching = 1'b1);
    for (int clock = 0; clock < 63; clock++) model.tick(switching, active, linear, 1'b0, 0);
    model.tick(switching, active, linear, 1'b1, u);
    return model.duty;
  endfunction

  task automatic test_pair_average();
    pair_average_model model;
    canceller_model    canceller;
    int                seen;
    int                previous;
    int                u;
    int                low;
    int                high;

    model = new();

    // Example of the specification
    foreach (PairExample[i]) begin
      seen = pair_strobe(model, PairExample[i]);
      expect_equal($sformatf("example strobe %0d", i), seen, PairExampleDuty[i]);
      expect_equal($sformatf("example strobe %0d averaged", i), model.averaged, i > 0);
    end
    expect_equal("example averages", model.averages, 3);

    // Rounding, halves upward, and both ends of the range
    model.reset();
    void'(pair_strobe(model, 1000));
    expect_equal("even sum", pair_strobe(model, 1002), 1001);
    expect_equal("odd sum rounds up", pair_strobe(model, 1001), 1002);
    expect_equal("odd sum rounds up, falling", pair_strobe(model, 1000), 1001);
    void'(pair_strobe(model, 8191));
    expect_equal("top of the range", pair_strobe(model, 8191), 8191);
    expect_equal("8191 and 8190", pair_strobe(model, 8190), 8191);
    void'(pair_strobe(model, 0));
    expect_equal("bottom of the range", pair_strobe(model, 0), 0);
    expect_equal("0 and 1", pair_strobe(model, 1), 1);
    expect_equal("full swing up", pair_strobe(model, 8191), 4096);
    expect_equal("full swing down", pair_strobe(model, 0), 4096);

    // Other counts pass u' and leave paired clear
    for (int active = 1; active <= 8; active++) begin
      if (active == 4) continue;
      model.reset();
      void'(pair_strobe(model, 500, active));
      seen = pair_strobe(model, 700, active);
      expect_equal($sformatf("u' passes at N = %0d", active), seen, 700);
      expect_equal($sformatf("paired clear at N = %0d", active), model.paired, 0);
    end
    expect_equal("no average at other counts", model.averages, 0);

    // Fast mode: unaveraged in it and in the first LINEAR strobe after it
    model.reset();
    void'(pair_strobe(model, 600));
    void'(pair_strobe(model, 610));
    expect_equal("outside LINEAR", pair_strobe(model, 900, 4, 1'b0), 900);
    expect_equal("paired cleared outside LINEAR", model.paired, 0);
    expect_equal("first LINEAR strobe after a fast mode", pair_strobe(model, 640), 640);
    expect_equal("second LINEAR strobe after a fast mode", pair_strobe(model, 650), 645);

    // A fast mode between strobes, one clock long
    for (int clock = 0; clock < 20; clock++) model.tick(1'b1, 4, 1'b1, 1'b0, 0);
    model.tick(1'b1, 4, 1'b0, 1'b0, 0);
    expect_equal("fast mode between strobes", pair_strobe(model, 700), 700);

    // Fast mode in the strobe clock only
    for (int clock = 0; clock < 63; clock++) model.tick(1'b1, 4, 1'b1, 1'b0, 0);
    model.tick(1'b1, 4, 1'b0, 1'b1, 720);
    expect_equal("fast mode in the strobe clock", model.duty, 720);
    expect_equal("after the fast-mode strobe", pair_strobe(model, 730), 730);
    expect_equal("paired again", pair_strobe(model, 741), 736);

    // Not switching, and the first strobes after switching starts
    expect_equal("not switching", pair_strobe(model, 300, 4, 1'b1, 1'b0), 300);
    expect_equal("first strobe switching", pair_strobe(model, 320), 320);
    expect_equal("second strobe switching", pair_strobe(model, 330), 325);

    // Count changes: into four, a glitch between strobes, one in the strobe clock
    model.reset();
    void'(pair_strobe(model, 500, 3));
    expect_equal("first strobe at four phases", pair_strobe(model, 600), 600);
    expect_equal("second strobe at four phases", pair_strobe(model, 700), 650);
    for (int clock = 0; clock < 20; clock++) model.tick(1'b1, 4, 1'b1, 1'b0, 0);
    model.tick(1'b1, 5, 1'b1, 1'b0, 0);
    expect_equal("count away and back", pair_strobe(model, 800), 800);
    for (int clock = 0; clock < 63; clock++) model.tick(1'b1, 5, 1'b1, 1'b0, 0);
    model.tick(1'b1, 4, 1'b1, 1'b1, 900);
    expect_equal("count change in the strobe clock", model.duty, 900);
    expect_equal("paired after the change", pair_strobe(model, 1000), 950);

    // Random strobes against the mean of each pair
    model.reset();
    previous = 4000;
    void'(pair_strobe(model, previous));
    for (int i = 0; i < 20000; i++) begin
      u = (i % 64 == 0) ? ((i % 128 == 0) ? 0 : 8191) : int'($urandom_range(0, 8191));
      seen = pair_strobe(model, u);
      low = u < previous ? u : previous;
      high = u < previous ? previous : u;
      if (2 * seen - (u + previous) < 0 || 2 * seen - (u + previous) > 1 || seen < low || seen > high)
        fail($sformatf("average of %0d and %0d is %0d", previous, u, seen));
      previous = u;
    end
    expect_equal("random averages", model.averages, 20000);

    // Behind the canceller at four phases, strobes in consecutive slots from switch-on
    model.reset();
    canceller = new();
    foreach (PairExample[i]) begin
      for (int clock = 0; clock < 64; clock++) begin
        canceller.tick(1'b1, 4, i * 64 + clock, clock == 63, PairExample[i]);
        model.tick(1'b1, 4, 1'b1, clock == 63, canceller.u_out);
      end
      expect_equal($sformatf("canceller action, strobe %0d", i), int'(canceller.action),
                   i == 0 ? int'(CANCEL_RESEED) : int'(CANCEL_CORRECTED));
      expect_equal($sformatf("canceller correction, strobe %0d", i), canceller.correction, 0);
      expect_equal($sformatf("canceller and average, strobe %0d", i), model.duty, PairExampleDuty[i]);
    end
  endtask

  initial begin
    standin_active = 1'b0;
    injected_at = 0;
    rst_n = 1'b1;
    watchdog_clocks = WatchdogClocks;
    read_test_args("update_kinds", 1);
    if (!$value$plusargs("INJECT=%d", inject_arg)) inject_arg = 0;
    inject = inject_arg == 1;
    inject_detector = inject_arg == 2;
    void'($urandom(seed));

    case (test_name)
      "front_end":    test_front_end();
      "update_kinds": test_update_kinds();
      "gain_shift":   test_gain_shift();
      "derivative_span": test_derivative_span();
      "reg_map":      test_reg_map();
      "bus_monitor":  test_bus_monitor();
      "saturation":   test_saturation();
      "rounding":     test_rounding();
      "coef_bank":    test_coef_bank();
      "detector_filter": test_detector_filter();
      "detector_predict": test_detector_predict();
      "detector_runs": test_detector_runs();
      "detector_timing": test_detector_timing();
      "fast_seq_modes": test_fast_seq_modes();
      "fast_seq_limits": test_fast_seq_limits();
      "fast_seq_populated": test_fast_seq_populated();
      "fast_seq_follow": test_fast_seq_follow();
      "fast_seq_deferred": test_fast_seq_deferred();
      "phase_floor":  test_phase_floor();
      "phase_predict": test_phase_predict();
      "phase_demand": test_phase_demand();
      "balance_share": test_balance_share();
      "balance_pass_clear": test_balance_pass_clear();
      "balance_count_change": test_balance_count_change();
      "load_line_hysteresis": test_load_line_hysteresis();
      "scoreboard":   test_scoreboard();
      "canceller":    test_canceller();
      "pair_average": test_pair_average();
      default:        fail({"unknown test ", test_name});
    endcase

    finish_test();
  end

endmodule
