// Reset from X of the synthesized bvr_top netlist, run in Icarus Verilog
`timescale 1ps / 1ps

module tb_gate_x;

  localparam int NumPhases = 8;
  localparam int ErrW = 9;
  localparam int IsenseW = 8;
  localparam int VrefW = 11;
  localparam int ClockHalfPs = 1302;
  localparam int ClocksPerUs = 384;
  localparam int ResetClocks = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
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

  bvr_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .en_i          (1'b0),
      .err_valid_i   (1'b0),
      .err_data_i    ({ErrW{1'b0}}),
      .isense_valid_i({NumPhases{1'b0}}),
      .isense_data_i ({NumPhases * IsenseW{1'b0}}),
      .vref_o        (vref),
      .pwm_o         (pwm),
      .pwm_oe_o      (pwm_oe),
      .scl_i         (scl_line),
      .sda_i         (sda_line),
      .scl_oe_o      (scl_oe),
      .sda_oe_o      (sda_oe),
      .i2c_addr_i    (7'h2a),
      .pgood_o       (pgood),
      .fault_o       (fault)
  );

  always #(ClockHalfPs) clk = ~clk;

  int errors = 0;
  int clock_count = 0;
  bit check_on = 1'b0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR at clock %0d: %s", clock_count, what);
  endtask

  // Every control output known, and at its reset value, at every clock
  always @(negedge clk) begin
    clock_count++;
    if (check_on) begin
      if (^pwm === 1'bx) fail($sformatf("pwm_o unknown (%b)", pwm));
      else if (pwm !== '0) fail($sformatf("pwm_o %b, not 0", pwm));
      if (^pwm_oe === 1'bx) fail($sformatf("pwm_oe_o unknown (%b)", pwm_oe));
      else if (pwm_oe !== '0) fail($sformatf("pwm_oe_o %b, not 0", pwm_oe));
      if (^scl_oe === 1'bx) fail("scl_oe_o unknown");
      else if (scl_oe !== 1'b0) fail("scl_oe_o high");
      if (^sda_oe === 1'bx) fail("sda_oe_o unknown");
      else if (sda_oe !== 1'b0) fail("sda_oe_o high");
      if (^pgood === 1'bx) fail("pgood_o unknown");
      else if (pgood !== 1'b0) fail("pgood_o high");
      if (^fault === 1'bx) fail("fault_o unknown");
      else if (fault !== 1'b0) fail("fault_o high");
      if (^vref === 1'bx) fail($sformatf("vref_o unknown (%b)", vref));
      else if (vref !== '0) fail($sformatf("vref_o %0d, not 0", vref));
    end
  end

  // Reset from the all-X start, then 4 us with en_i low
  // The reset is asynchronous, so the outputs are checked from the second
  // clock of reset on.
  initial begin
    repeat (2) @(negedge clk);
    check_on = 1'b1;
    repeat (ResetClocks - 2) @(negedge clk);
    rst_n = 1'b1;
    repeat (4 * ClocksPerUs) @(negedge clk);
    $display("%0d clocks checked in and after reset", clock_count - 2);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
