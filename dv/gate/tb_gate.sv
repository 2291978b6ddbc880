// Pin-level testbench of the synthesized bvr_top netlist, run in Verilator
module tb_gate
  import bvr_pkg::*;
;

  localparam int HalfPeriodPs = 1302;
  localparam real ClockNs = 2.604;
  localparam real AdcLsb = 0.625e-3;
  localparam int ClocksPerUs = 384;
  localparam int ResetClocks = 16;
  localparam i2c_addr_t I2cAddress = 7'h2a;

  // Soft start at the reset rate: code k first shows ceil(k * 2^16 / rate) clocks in
  localparam longint SoftStartRate = CfgDefault.ref_gen.soft_start_rate;
  localparam longint RampClocks = ((longint'(BootVid) << 16) + SoftStartRate - 1) / SoftStartRate
                                - ((longint'(1) << 16) + SoftStartRate - 1) / SoftStartRate;
  localparam longint SoftStartLimit = 200_000;
  localparam int LinearCode = 480;

  // Pass limits
  localparam real TrackLow = 50e-3;
  localparam real TrackLinear = 15e-3;
  localparam real TrackSteady = 10e-3;
  localparam real StartLoad = 2.0;
  localparam real BaseLoad = 60.0;
  localparam real BaseSlew = 10.0;
  localparam real StepAmps = 40.0;
  localparam real StepSlew = 400.0;
  localparam real DetectLimitNs = 250.0;
  localparam real UndershootLimit = 50e-3;
  localparam int SettleClocks = 30 * ClocksPerUs;
  localparam int WindowClocks = 10 * ClocksPerUs;
  localparam int StepWatchClocks = 30 * ClocksPerUs;

  // Pins
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic en = 1'b0;
  logic err_valid;
  logic [ErrW-1:0] err_data;
  logic [NumPhases-1:0] isense_valid;
  logic [NumPhases-1:0][IsenseW-1:0] isense_data;
  logic [VrefW-1:0] vref;
  logic [NumPhases-1:0] pwm;
  logic [NumPhases-1:0] pwm_oe;
  logic scl;
  logic sda;
  logic scl_oe;
  logic sda_oe;
  logic pgood;
  logic fault;

  always #(HalfPeriodPs) clk = ~clk;

  // The netlist has flat vectors where the RTL has packed arrays
  bvr_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .en_i          (en),
      .err_valid_i   (err_valid),
      .err_data_i    (err_data),
      .isense_valid_i(isense_valid),
      .isense_data_i (isense_data),
      .vref_o        (vref),
      .pwm_o         (pwm),
      .pwm_oe_o      (pwm_oe),
      .scl_i         (scl),
      .sda_i         (sda),
      .scl_oe_o      (scl_oe),
      .sda_oe_o      (sda_oe),
      .i2c_addr_i    (I2cAddress),
      .pgood_o       (pgood),
      .fault_o       (fault)
  );

  // Bus models of the top-level testbench
  bvr_tb_i2c_ctrl u_i2c (
      .rst_ni  (rst_n),
      .scl_oe_i(scl_oe),
      .sda_oe_i(sda_oe),
      .scl_o   (scl),
      .sda_o   (sda)
  );

  initial u_i2c.target_address = I2cAddress;

  bvr_tb_plant u_plant (
      .clk_i   (clk),
      .pwm_i   (pwm),
      .pwm_oe_i(pwm_oe)
  );

  bvr_tb_adc u_adc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .vref_i     (vref),
      .vout_i     (u_plant.vout),
      .err_valid_o(err_valid),
      .err_data_o (err_data)
  );

  bvr_tb_isense u_isense (
      .clk_i         (clk),
      .pwm_i         (pwm),
      .pwm_oe_i      (pwm_oe),
      .il_i          (u_plant.il),
      .isense_valid_o(isense_valid),
      .isense_data_o (isense_data)
  );

  // The first reset is hidden from the monitor for one clock, because the
  // netlist flops start from random values and take reset at the first edge.
  bit first_edge_seen = 1'b0;
  logic checker_rst_n;

  always @(posedge clk) first_edge_seen <= 1'b1;
  assign checker_rst_n = rst_n || !first_edge_seen;

  // The netlist has no mode signal, so the monitor exempts fast mode only
  // where every populated phase is high at the pins.
  bvr_tb_pwm_monitor u_monitor (
      .clk_i   (clk),
      .rst_ni  (checker_rst_n),
      .pwm_i   (pwm),
      .pwm_oe_i(pwm_oe),
      .vref_i  (vref),
      .pgood_i (pgood),
      .fault_i (fault),
      .scl_oe_i(scl_oe),
      .sda_oe_i(sda_oe),
      .mode_i  (MODE_LINEAR)
  );

  // Results
  string test_name;
  string fail_reason = "";
  int unsigned fail_count = 0;
  longint unsigned clock_count = 0;

  always @(posedge clk) clock_count++;

  task automatic fail(input string reason);
    fail_count++;
    if (fail_reason == "") fail_reason = reason;
    if (fail_count <= 20) $display("%t ERROR: %s", $time, reason);
  endtask

  task automatic check(input bit condition, input string reason);
    if (!condition) fail(reason);
  endtask

  task automatic note(input string text);
    $display("%t %s: %s", $time, test_name, text);
  endtask

  task automatic wait_clocks(input longint unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic real setpoint();
    return real'(vref) * AdcLsb;
  endfunction

  function automatic real distance(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // No fault from the end of reset, and pgood_o high from its rise on
  bit fault_watch = 1'b0;
  bit pgood_watch = 1'b0;

  always @(negedge clk) begin
    if (fault_watch && fault !== 1'b0) fail($sformatf("fault_o high at vout %.4f V", u_plant.vout));
    if (pgood_watch && pgood !== 1'b1) fail($sformatf("pgood_o low at vout %.4f V", u_plant.vout));
  end

  // Fast mode at the pins: every phase high in one clock, timed at the posedge
  // that ends that clock, as the plant times the first clock of a load step
  longint unsigned pins_fast_rises = 0;
  realtime pins_fast_rise_time = 0;
  bit pins_fast_q = 1'b0;

  always @(posedge clk) begin
    bit pins_fast;
    pins_fast = (pwm & pwm_oe) === '1;
    if (pins_fast && !pins_fast_q) begin
      pins_fast_rises++;
      pins_fast_rise_time = $realtime;
    end
    pins_fast_q = pins_fast;
  end

  task automatic track_output(input int clocks, input real window, input string what);
    real worst;
    worst = 0.0;
    repeat (clocks) begin
      @(negedge clk);
      if (distance(u_plant.vout - setpoint()) > worst) worst = distance(u_plant.vout - setpoint());
    end
    note($sformatf("%s: worst |vout - vref| %.2f mV", what, worst * 1e3));
    check(worst <= window, $sformatf(
          "%s: vout off the reference by %.2f mV (limit %.1f)", what, worst * 1e3, window * 1e3));
  endtask

  task automatic read_expect(input reg_addr_t addr, input reg_data_t expected, input string what);
    reg_data_t value;
    bit ack;
    u_i2c.read_register(addr, value, ack);
    note($sformatf("%s read 0x%04h", what, value));
    check(ack, $sformatf("I2C read of %s not acknowledged", what));
    check(value == expected, $sformatf("%s read 0x%04h, expected 0x%04h", what, value, expected));
  endtask

  // Soft start to the boot VID at the reset rate, then a 40 A step on 60 A
  task automatic test_soft_start_step();
    longint unsigned start;
    longint unsigned first_code_clock;
    longint unsigned target_clock;
    longint unsigned pgood_clock;
    longint unsigned rises;
    real worst;
    real worst_low;
    real diff;
    real baseline;
    real v_min;
    real detect_ns;

    rst_n = 1'b0;
    wait_clocks(ResetClocks);
    rst_n = 1'b1;
    wait_clocks(4);
    fault_watch = 1'b1;
    u_plant.set_load(StartLoad);
    en = 1'b1;

    // Reference ramp and output tracking
    start = clock_count;
    first_code_clock = 0;
    target_clock = 0;
    pgood_clock = 0;
    worst = 0.0;
    worst_low = 0.0;
    while (pgood_clock == 0 && clock_count - start < SoftStartLimit) begin
      @(negedge clk);
      if (vref != 0 && first_code_clock == 0) first_code_clock = clock_count;
      if (vref == BootVid && target_clock == 0) target_clock = clock_count;
      if (pgood === 1'b1) pgood_clock = clock_count;
      if (pwm_oe !== '0) begin
        diff = distance(u_plant.vout - setpoint());
        if (vref > LinearCode && diff > worst) worst = diff;
        if (diff > worst_low) worst_low = diff;
      end
    end
    check(pgood_clock != 0, "pgood_o never rose");
    pgood_watch = pgood_clock != 0;
    check(target_clock != 0 && target_clock - first_code_clock == RampClocks, $sformatf(
          "ramp from code 1 to %0d took %0d clocks, not %0d", BootVid,
          target_clock - first_code_clock, RampClocks));
    note($sformatf("ramp in %0d clocks, pgood_o %0d clocks after enable, vout %.4f V",
                   target_clock - first_code_clock, pgood_clock - start, u_plant.vout));
    note($sformatf("worst |vout - vref| while switching %.2f mV, above code %0d %.2f mV",
                   worst_low * 1e3, LinearCode, worst * 1e3));
    check(worst_low <= TrackLow, "output off the soft-start reference");
    check(worst <= TrackLinear, $sformatf("output off the soft-start reference above code %0d",
                                          LinearCode));

    // Base load
    u_plant.set_load(BaseLoad, BaseSlew);
    while (u_plant.load_source < BaseLoad) @(negedge clk);
    wait_clocks(SettleClocks);
    track_output(WindowClocks, TrackSteady, $sformatf("at %.0f A", BaseLoad));

    // Step from the mean output of one carrier period, then recovery
    baseline = 0.0;
    repeat (CarrierCounts) begin
      @(negedge clk);
      baseline += u_plant.vout;
    end
    baseline /= CarrierCounts;
    v_min = baseline;
    rises = pins_fast_rises;
    u_plant.step_load(BaseLoad + StepAmps, StepSlew);
    repeat (StepWatchClocks) begin
      @(negedge clk);
      if (u_plant.vout < v_min) v_min = u_plant.vout;
    end
    detect_ns = -1.0;
    if (pins_fast_rises != rises)
      detect_ns = (pins_fast_rise_time - u_plant.step_start_time) / (2 * HalfPeriodPs) * ClockNs;
    note($sformatf("%.0f A step at %.0f A/us: every phase high %.1f ns after the ramp start, undershoot %.2f mV",
                   StepAmps, StepSlew, detect_ns, (baseline - v_min) * 1e3));
    check(detect_ns >= 0.0, "fast mode never seen at the pins");
    check(detect_ns <= DetectLimitNs, $sformatf("fast mode %.1f ns after the ramp start", detect_ns));
    check(baseline - v_min <= UndershootLimit, "undershoot past its limit");
    track_output(WindowClocks, TrackSteady, "after the step");

    // Register reads through the pins, values from the register map
    read_expect(AddrId, 16'hb801, "ID");
    read_expect(AddrSeqStatus, 16'h003a, "SEQ_STATUS (ON, switching, OV and UV armed)");
    read_expect(AddrFaultStatus, 16'h0000, "FAULT_STATUS");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "soft_start_step";
    $display("tb_gate: test %s", test_name);
    case (test_name)
      "soft_start_step": test_soft_start_step();
      default: fail({"unknown test ", test_name});
    endcase

    if (u_monitor.error_count != 0)
      fail($sformatf("PWM monitor: %0d errors, first: %s", u_monitor.error_count,
                     u_monitor.first_error));
    if (u_i2c.error_count != 0) fail($sformatf("I2C controller: %s", u_i2c.first_error));
    $display("tb_gate: %0d clocks, %0d pulses, shortest pulse %0d, shortest gap %0d, fast-mode clocks %0d",
             clock_count, u_monitor.pulses, u_monitor.min_pulse, u_monitor.min_gap,
             u_monitor.fast_clocks);
    if (fail_reason == "") begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", fail_reason);
      $fatal(1, "test failed");
    end
  end

endmodule
