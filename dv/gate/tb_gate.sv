// Pin-level testbench of the synthesized bvr_top netlist
`timescale 1ps / 1ps

module tb_gate;

  localparam int NumPhases = 8;
  localparam int ErrW = 9;
  localparam int IsenseW = 8;
  localparam int VrefW = 11;
  localparam int SampleSpacing = 16;
  localparam int ClocksPerUs = 384;
  localparam int ClockHalfPs = 1302;
  localparam int ResetClocks = 16;
  localparam int ResetSyncClocks = 4;
  localparam int IsenseDelay = 4;
  localparam int BootVid = 1280;
  localparam int LinearCode = 480;
  localparam int SoftStartRate = 683;

  // Plant and sense models
  localparam real Dt = 2.604e-9;
  localparam real Vin = 12.0;
  localparam real Inductance = 150e-9;
  localparam real Capacitance = 1.5e-3;
  localparam real Esr = 0.3e-3;
  localparam real DiodeDrop = 0.7;
  localparam real AdcLsb = 0.625e-3;
  localparam real IsenseLsb = 0.125;

  // Pass limits
  localparam int SoftStartLimit = 200_000;
  localparam int FastEntryClocks = 96;
  localparam real TrackLow = 50e-3;
  localparam real TrackLinear = 15e-3;
  localparam real TrackSteady = 10e-3;
  localparam real StepAmps = 40.0;
  localparam real StepSlew = 400.0;
  localparam real BaseAmps = 60.0;
  localparam real BaseSlew = 10.0;
  localparam real UndershootLimit = 50e-3;
  localparam int SettleClocks = 30 * ClocksPerUs;
  localparam int WindowClocks = 10 * ClocksPerUs;
  localparam int StepWatchClocks = 30 * ClocksPerUs;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic err_valid = 1'b0;
  logic [ErrW-1:0] err_data = '0;
  logic [NumPhases-1:0] isense_valid = '0;
  logic [NumPhases*IsenseW-1:0] isense_data = '0;
  wire [VrefW-1:0] vref;
  wire [NumPhases-1:0] pwm;
  wire [NumPhases-1:0] pwm_oe;
  wire scl_oe;
  wire sda_oe;
  wire pgood;
  wire fault;

  // Idle I2C bus with its pull-ups
  wire scl_line = scl_oe !== 1'b1;
  wire sda_line = sda_oe !== 1'b1;

  bvr_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .en_i(en),
      .err_valid_i(err_valid),
      .err_data_i(err_data),
      .isense_valid_i(isense_valid),
      .isense_data_i(isense_data),
      .vref_o(vref),
      .pwm_o(pwm),
      .pwm_oe_o(pwm_oe),
      .scl_i(scl_line),
      .sda_i(sda_line),
      .scl_oe_o(scl_oe),
      .sda_oe_o(sda_oe),
      .i2c_addr_i(7'h4a),
      .pgood_o(pgood),
      .fault_o(fault)
  );

  always #(ClockHalfPs) clk = ~clk;

  // Plant state
  real il[NumPhases];
  real on_start[NumPhases];
  int on_clocks[NumPhases];
  int sense_wait[NumPhases];
  int sense_code[NumPhases];
  real vc = 0.0;
  real vout = 0.0;
  real i_total = 0.0;
  real load = 0.0;
  real load_goal = 0.0;
  real load_slew = 0.0;
  longint clock_count = 0;
  int errors = 0;
  bit x_check_on = 1'b0;

  initial begin
    for (int k = 0; k < NumPhases; k++) begin
      il[k] = 0.0;
      on_clocks[k] = 0;
      sense_wait[k] = 0;
      sense_code[k] = 0;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at clock %0d: %s", clock_count, what);
  endtask

  // Averaged power stage, one step per clock
  // The pins are read just before the edge, so each step integrates the switch
  // state held during the clock that ends there.
  always @(posedge clk) begin
    real v_sw;
    real i_cap;
    clock_count++;

    if (load < load_goal) load = (load + load_slew > load_goal) ? load_goal : load + load_slew;
    else if (load > load_goal) load = (load - load_slew < load_goal) ? load_goal : load - load_slew;

    i_total = 0.0;
    for (int k = 0; k < NumPhases; k++) begin
      if (pwm_oe[k] === 1'b1) begin
        v_sw  = (pwm[k] === 1'b1) ? Vin : 0.0;
        il[k] = il[k] + (v_sw - vout) * Dt / Inductance;
      end else if (il[k] > 0.0) begin
        il[k] = il[k] - (DiodeDrop + vout) * Dt / Inductance;
        if (il[k] < 0.0) il[k] = 0.0;
      end else if (il[k] < 0.0) begin
        il[k] = il[k] + (Vin + DiodeDrop - vout) * Dt / Inductance;
        if (il[k] > 0.0) il[k] = 0.0;
      end
      i_total += il[k];
    end

    i_cap = i_total - ((vout < 0.05) ? load * (vout > 0.0 ? vout / 0.05 : 0.0) : load);
    vc += i_cap * Dt / Capacitance;
    vout = vc + Esr * i_cap;
  end

  // Error ADC, one strobe every 16 clocks
  always @(posedge clk) begin
    int code;
    if (clock_count % SampleSpacing == 0 && ^vref !== 1'bx) begin
      code = $rtoi($floor((vref * AdcLsb - vout) / AdcLsb + 0.5));
      if (code > 255) code = 255;
      if (code < -256) code = -256;
      err_valid <= 1'b1;
      err_data  <= code[ErrW-1:0];
    end else begin
      err_valid <= 1'b0;
      err_data  <= '0;
    end
  end

  // Phase-current sense
  // A pulse's mid on-time current is the mean of its first and last current,
  // because the inductor current ramps linearly while the high side is on.
  always @(posedge clk) begin
    real mid;
    for (int k = 0; k < NumPhases; k++) begin
      isense_valid[k] <= 1'b0;
      if (pwm[k] === 1'b1 && pwm_oe[k] === 1'b1) begin
        if (on_clocks[k] == 0) on_start[k] = il[k];
        on_clocks[k]++;
      end else if (on_clocks[k] > 0) begin
        mid = 0.5 * (on_start[k] + il[k]);
        sense_code[k] = $rtoi($floor(mid / IsenseLsb + 0.5));
        if (sense_code[k] < 0) sense_code[k] = 0;
        if (sense_code[k] > 255) sense_code[k] = 255;
        sense_wait[k] = IsenseDelay;
        on_clocks[k]  = 0;
      end
      if (sense_wait[k] > 0) begin
        sense_wait[k]--;
        if (sense_wait[k] == 0) begin
          isense_valid[k] <= 1'b1;
          isense_data[k*IsenseW+:IsenseW] <= sense_code[k][IsenseW-1:0];
        end
      end
    end
  end

  // Control outputs must be known at every clock once reset has been left
  always @(negedge clk) begin
    if (x_check_on) begin
      if (^pwm === 1'bx) fail($sformatf("pwm_o unknown (%b)", pwm));
      if (^pwm_oe === 1'bx) fail($sformatf("pwm_oe_o unknown (%b)", pwm_oe));
      if (^scl_oe === 1'bx) fail("scl_oe_o unknown");
      if (^sda_oe === 1'bx) fail("sda_oe_o unknown");
      if (^pgood === 1'bx) fail("pgood_o unknown");
      if (^fault === 1'bx) fail("fault_o unknown");
      if (^vref === 1'bx) fail($sformatf("vref_o unknown (%b)", vref));
    end
  end

  function automatic real setpoint();
    return vref * AdcLsb;
  endfunction

  function automatic real abs_real(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic wait_clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic leave_reset();
    rst_n = 1'b0;
    wait_clocks(ResetClocks);
    rst_n = 1'b1;
    wait_clocks(ResetSyncClocks);
    x_check_on = 1'b1;
  endtask

  // Reset from X, then idle with en_i low
  task automatic test_reset_x();
    leave_reset();
    wait_clocks(4 * ClocksPerUs);
    if (pgood !== 1'b0) fail("pgood_o high while disabled");
    if (fault !== 1'b0) fail("fault_o high after reset");
    if (vref !== '0) fail("vref_o not 0 while disabled");
  endtask

  // Soft start to the boot VID at the reset rate, then a 40 A step on 60 A
  task automatic test_soft_start_step();
    longint start;
    longint first_code_clock;
    longint target_clock;
    longint ramp_clocks;
    longint step_clock;
    longint fast_clock;
    real worst;
    real diff;
    real v_min;

    leave_reset();
    load = 2.0;
    load_goal = 2.0;
    en = 1'b1;

    // Code k first shows ceil(k * 2^16 / rate) clocks into the ramp
    ramp_clocks = ((longint'(BootVid) << 16) + SoftStartRate - 1) / SoftStartRate
                - ((longint'(1) << 16) + SoftStartRate - 1) / SoftStartRate;

    start = clock_count;
    first_code_clock = -1;
    target_clock = -1;
    worst = 0.0;
    while (pgood !== 1'b1 && clock_count - start < SoftStartLimit) begin
      @(negedge clk);
      if (fault !== 1'b0) fail("fault_o during soft start");
      if (first_code_clock < 0 && vref != 0) first_code_clock = clock_count;
      if (target_clock < 0 && vref == BootVid) target_clock = clock_count;
      if (pwm_oe !== '0) begin
        diff = abs_real(vout - setpoint());
        if (diff > TrackLow || (vref > LinearCode && diff > TrackLinear))
          if (diff > worst) worst = diff;
      end
    end
    if (pgood !== 1'b1) fail("pgood_o never rose");
    if (vref != BootVid) fail($sformatf("vref_o %0d at pgood_o, not the boot VID", vref));
    if (target_clock - first_code_clock != ramp_clocks)
      fail($sformatf("ramp from code 1 to the boot VID took %0d clocks, not %0d",
                     target_clock - first_code_clock, ramp_clocks));
    if (worst > 0.0) fail($sformatf("output off the soft-start reference by %.1f mV", worst * 1e3));
    $display("ramp %0d clocks, pgood_o after %0d clocks, vout %.4f V",
             target_clock - first_code_clock, clock_count - start, vout);

    // Raise the load to the base current and settle
    load_slew = BaseSlew * 1e6 * Dt;
    load_goal = BaseAmps;
    while (load < BaseAmps) @(negedge clk);
    wait_clocks(SettleClocks);
    worst = 0.0;
    repeat (WindowClocks) begin
      @(negedge clk);
      diff = abs_real(vout - setpoint());
      if (diff > worst) worst = diff;
    end
    $display("at %.0f A: worst |vout - vref| %.2f mV", load, worst * 1e3);
    if (worst > TrackSteady) fail("output off the reference at the base load");

    // Step, aligned to an ADC strobe
    while (clock_count % SampleSpacing != 0) @(negedge clk);
    step_clock = clock_count;
    fast_clock = -1;
    v_min = vout;
    load_slew = StepSlew * 1e6 * Dt;
    load_goal = BaseAmps + StepAmps;
    repeat (StepWatchClocks) begin
      @(negedge clk);
      if (fault !== 1'b0) fail("fault_o after the step");
      if (pgood !== 1'b1) fail("pgood_o fell after the step");
      if (vout < v_min) v_min = vout;
      if (fast_clock < 0 && (pwm & pwm_oe) === {NumPhases{1'b1}}) fast_clock = clock_count;
    end
    $display("step %.0f A at %.0f A/us: all phases on after %0d clocks, undershoot %.1f mV",
             StepAmps, StepSlew, fast_clock - step_clock, (setpoint() - v_min) * 1e3);
    if (fast_clock < 0 || fast_clock - step_clock > FastEntryClocks)
      fail("fast response did not begin within 250 ns of the step");
    if (setpoint() - v_min > UndershootLimit) fail("undershoot past its limit");

    worst = 0.0;
    repeat (WindowClocks) begin
      @(negedge clk);
      diff = abs_real(vout - setpoint());
      if (diff > worst) worst = diff;
    end
    $display("after the step: worst |vout - vref| %.2f mV", worst * 1e3);
    if (worst > TrackSteady) fail("output did not return to the reference after the step");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "reset_x";
    // Icarus 13 cannot run a case statement on a string
    if (test == "reset_x") test_reset_x();
    else if (test == "soft_start_step") test_soft_start_step();
    else fail({"unknown test ", test});
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
