// Unit testbench of the error front end and the synchronizer wrappers
`timescale 1ps / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_front_end;
  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b1;
  localparam int unsigned HalfPeriod = 1302;
  localparam int unsigned CycleLimit = 400_000;
  localparam int unsigned Spacing = 16;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned CountMax = 255;

  logic clk = 1'b0;
  logic rst_pin_n = 1'b0;
  logic dut_rst_n;

  front_end_cfg_t cfg;
  logic err_valid = 1'b0;
  err_t err_data = '0;

  logic raw_valid;
  err_t raw_data;
  logic dec_valid;
  dec_t dec_data;
  logic adc_lost;
  front_end_status_t status;

  int unsigned lost_clocks;
  longint unsigned cycle = 0;
  int checked_cycles = 0;
  int dec_seen = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  bvr_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_pin_n),
      .rst_no(dut_rst_n)
  );

  bvr_front_end u_dut (
      .clk_i      (clk),
      .rst_ni     (dut_rst_n),
      .cfg_i      (cfg),
      .err_valid_i(err_valid),
      .err_data_i (err_data),
      .raw_valid_o(raw_valid),
      .raw_data_o (raw_data),
      .dec_valid_o(dec_valid),
      .dec_data_o (dec_data),
      .adc_lost_o (adc_lost),
      .status_o   (status)
  );

  // Wrappers under test in the sync_wrappers test
  logic wrap_rst_pin_n = 1'b0;
  logic wrap_rst_n;
  logic [3:0] sync_in = 4'h0;
  logic [3:0] sync_out;

  bvr_rst_sync u_wrap_rst_sync (
      .clk_i (clk),
      .rst_ni(wrap_rst_pin_n),
      .rst_no(wrap_rst_n)
  );

  bvr_sync #(
      .Width(4),
      .ResetValue(4'hA)
  ) u_wrap_sync (
      .clk_i (clk),
      .rst_ni(wrap_rst_n),
      .d_i   (sync_in),
      .q_o   (sync_out)
  );

  `include "bvr_tb_report.svh"

  function automatic err_t random_code();
    int unsigned pick;
    pick = random_below(16);
    if (pick == 0) return err_t'(-256);
    if (pick == 1) return err_t'(255);
    return err_t'(random_below(512));
  endfunction

  // One clock at the pins, driven at the falling edge
  task automatic drive(input logic valid, input err_t data);
    @(negedge clk);
    err_valid <= valid;
    err_data  <= valid ? data : err_t'(random_below(512));
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) drive(1'b0, '0);
  endtask

  // Strobe followed by idle clocks, so that the next strobe comes gap clocks later
  task automatic strobe_gap(input err_t data, input int unsigned gap);
    drive(1'b1, data);
    if (gap > 1) idle(gap - 1);
  endtask

  task automatic reset_pins();
    @(negedge clk);
    rst_pin_n <= 1'b0;
    err_valid <= 1'b0;
    repeat (3) @(negedge clk);
    rst_pin_n <= 1'b1;
    wait (dut_rst_n);
  endtask

  // Reference model
  logic model_seen;
  longint model_pin_cycle;
  longint model_last_accept;
  int model_drops;
  int model_group_count;
  int model_group_sum;
  logic exp_raw_valid;
  int exp_raw_data;
  logic exp_dec_valid;
  int exp_dec_data;
  logic exp_adc_lost;
  int exp_spacing_errors;

  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      model_seen = 1'b0;
      model_pin_cycle = 0;
      model_last_accept = 0;
      model_drops = 0;
      model_group_count = 0;
      model_group_sum = 0;
      exp_raw_valid = 1'b0;
      exp_raw_data = 0;
      exp_dec_valid = 1'b0;
      exp_dec_data = 0;
      exp_adc_lost = 1'b0;
      exp_spacing_errors = 0;
    end else begin
      // Decimation of the raw sample shown in the clock now ending
      exp_dec_valid = 1'b0;
      if (exp_raw_valid) begin
        model_group_sum += exp_raw_data;
        model_group_count++;
        if (model_group_count == GroupSize) begin
          exp_dec_valid = 1'b1;
          exp_dec_data = model_group_sum;
          model_group_sum = 0;
          model_group_count = 0;
        end
      end

      // Pins of the clock now ending
      model_pin_cycle++;
      exp_raw_valid = 1'b0;
      if (err_valid) begin
        if (!model_seen || model_pin_cycle - model_last_accept >= Spacing) begin
          model_seen = 1'b1;
          model_last_accept = model_pin_cycle;
          exp_raw_valid = 1'b1;
          exp_raw_data = int'(err_data);
        end else begin
          model_drops++;
        end
      end

      exp_spacing_errors = model_drops > CountMax ? CountMax : model_drops;
      exp_adc_lost = model_seen &&
          (model_pin_cycle + 1 - model_last_accept >= longint'(cfg.adc_lost_clocks));
    end
  end

  // Every clock is compared at the falling edge
  always @(negedge clk) begin
    if (!dut_rst_n) begin
      if (raw_valid !== 1'b0 || dec_valid !== 1'b0 || adc_lost !== 1'b0 ||
          status !== '0 || raw_data !== '0 || dec_data !== '0) begin
        fail($sformatf("outputs not at reset values during reset, cycle %0d", cycle));
      end
    end else begin
      checked_cycles++;
      if (raw_valid !== exp_raw_valid) begin
        fail($sformatf("raw_valid %b, expected %b, cycle %0d", raw_valid, exp_raw_valid, cycle));
      end
      if (exp_raw_valid && int'(raw_data) != exp_raw_data) begin
        fail($sformatf("raw_data %0d, expected %0d, cycle %0d", raw_data, exp_raw_data, cycle));
      end
      if (dec_valid !== exp_dec_valid) begin
        fail($sformatf("dec_valid %b, expected %b, cycle %0d", dec_valid, exp_dec_valid, cycle));
      end
      if (exp_dec_valid) begin
        dec_seen++;
        if (int'(dec_data) != exp_dec_data) begin
          fail($sformatf("dec_data %0d, expected %0d, cycle %0d", dec_data, exp_dec_data, cycle));
        end
      end
      if (adc_lost !== exp_adc_lost || status.adc_lost !== exp_adc_lost) begin
        fail($sformatf("adc_lost %b, expected %b, cycle %0d", adc_lost, exp_adc_lost, cycle));
      end
      if (int'(status.spacing_errors) != exp_spacing_errors) begin
        mismatch("spacing count", int'(status.spacing_errors), exp_spacing_errors);
      end
    end
  end

  // Direct checks at the current falling edge, on top of the model
  task automatic expect_spacing_errors(input int expected, input string where);
    if (int'(status.spacing_errors) != expected) begin
      fail($sformatf("%s: count %0d, expected %0d", where, status.spacing_errors, expected));
    end
  endtask

  // Tests
  task automatic test_normal_spacing();
    int unsigned dec_before;
    longint unsigned last_dec_cycle;
    dec_before = dec_seen;
    for (int i = 0; i < 256; i++) strobe_gap(random_code(), Spacing);
    idle(4);
    if (dec_seen - dec_before != 64)
      fail($sformatf("%0d decimated samples", dec_seen - dec_before));
    if (status.spacing_errors != 0) fail("spacing error at 16-clock spacing");

    // Decimated strobes 64 clocks apart
    last_dec_cycle = 0;
    for (int i = 0; i < 64; i++) strobe_gap(random_code(), Spacing);
    fork
      begin
        for (int i = 0; i < 40; i++) strobe_gap(random_code(), Spacing);
      end
      begin
        for (int i = 0; i < 8; i++) begin
          @(negedge clk iff dec_valid);
          if (last_dec_cycle != 0 && cycle - last_dec_cycle != 64) begin
            fail($sformatf("decimated strobes %0d clocks apart", cycle - last_dec_cycle));
          end
          last_dec_cycle = cycle;
        end
      end
    join
  endtask

  task automatic test_spacing_edges();
    strobe_gap(err_t'(10), Spacing);
    strobe_gap(err_t'(11), Spacing - 1);
    strobe_gap(err_t'(12), 1);
    strobe_gap(err_t'(13), Spacing);
    expect_spacing_errors(1, "strobe at 15 clocks");

    // The dropped strobe does not restart the spacing
    strobe_gap(err_t'(14), Spacing);
    expect_spacing_errors(1, "strobe at 16 clocks");

    strobe_gap(err_t'(15), 2);
    strobe_gap(err_t'(16), Spacing - 2);
    strobe_gap(err_t'(17), Spacing);
    expect_spacing_errors(2, "strobes at 2 then 16 clocks");
    if (dec_seen != 1) fail("strobes 10, 11, 13 and 14 make one group");
  endtask

  task automatic test_burst();
    int drops;
    strobe_gap(err_t'(1), Spacing);
    drops = 0;

    // Every clock, then every other clock, all inside one spacing window
    for (int i = 0; i < Spacing - 1; i++) begin
      drive(1'b1, random_code());
      drops++;
    end
    strobe_gap(random_code(), Spacing);
    for (int i = 0; i < 7; i++) begin
      strobe_gap(random_code(), 2);
      drops++;
    end
    strobe_gap(random_code(), Spacing);
    expect_spacing_errors(drops, "burst");
    idle(1);

    // Random gaps
    for (int i = 0; i < 400; i++) strobe_gap(random_code(), 1 + random_below(24));
    idle(Spacing);
  endtask

  task automatic test_count_saturation();
    // Valid held high, so one strobe in 16 is accepted and 300 are dropped
    for (int i = 0; i < 20 * Spacing; i++) drive(1'b1, random_code());
    idle(Spacing);
    expect_spacing_errors(CountMax, "after 300 drops");
    for (int i = 0; i < 20; i++) strobe_gap(random_code(), 1);
    idle(1);
    expect_spacing_errors(CountMax, "held at saturation");
  endtask

  task automatic test_decimation_random();
    int unsigned dec_before;
    dec_before = dec_seen;
    for (int i = 0; i < 4000; i++) strobe_gap(random_code(), Spacing + random_below(3));

    // Full-scale groups
    for (int i = 0; i < 8; i++) strobe_gap(err_t'(-256), Spacing);
    for (int i = 0; i < 8; i++) strobe_gap(err_t'(255), Spacing);
    idle(4);
    if (dec_seen - dec_before != 1004)
      fail($sformatf("%0d decimated samples", dec_seen - dec_before));
  endtask

  task automatic test_adc_lost();
    longint unsigned strobe_cycle;
    int unsigned limit;
    limit = cfg.adc_lost_clocks;

    // No strobe yet, so no fault however long the wait
    idle(3 * CountMax + 100);
    if (adc_lost) fail("ADC lost before the first strobe");

    for (int round = 0; round < 3; round++) begin
      drive(1'b1, random_code());
      strobe_cycle = cycle;
      while (cycle < strobe_cycle + limit - 1) drive(1'b0, '0);
      if (adc_lost) fail($sformatf("ADC lost one clock early (cycle %0d)", cycle - strobe_cycle));
      drive(1'b0, '0);
      if (!adc_lost) fail($sformatf("ADC lost missing at %0d clocks", limit));
      idle(20 + random_below(50));
      if (!adc_lost) fail("ADC lost dropped without a strobe");

      // The next accepted strobe clears it in the clock after the pins
      drive(1'b1, random_code());
      drive(1'b0, '0);
      if (adc_lost) fail("ADC lost still high after an accepted strobe");
      idle(Spacing);
    end

    for (int i = 0; i < 10; i++) strobe_gap(random_code(), Spacing);
    idle(limit + 5);
  endtask

  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 20 + random_below(40); i++) begin
        strobe_gap(random_code(), 1 + random_below(Spacing + 8));
      end

      // Raw reset at an arbitrary point inside a clock
      #(1 + random_below(2 * HalfPeriod - 2));
      rst_pin_n = 1'b0;
      #(1);
      if (raw_valid || dec_valid || adc_lost || status != '0) begin
        fail("outputs not cleared at once by reset");
      end
      repeat (1 + random_below(4)) @(negedge clk);
      err_valid <= 1'b1;
      rst_pin_n <= 1'b1;
      wait (dut_rst_n);

      // Strobe in the first clock after reset, then a close one
      drive(1'b1, random_code());
      drive(1'b1, random_code());
      if (!raw_valid) fail("strobe in the first clock after reset not accepted");
      drive(1'b0, '0);
      if (status.spacing_errors != 1) fail("spacing not checked after reset");
    end
    idle(100);
  endtask

  task automatic test_sync_wrappers();
    logic [3:0] value;
    logic [3:0] previous;
    // Reset synchronizer, released at different points of a clock
    for (int round = 0; round < 4; round++) begin
      longint unsigned release_cycle;
      @(negedge clk);
      #(round * 300);
      wrap_rst_pin_n = 1'b0;
      #(1);
      if (wrap_rst_n !== 1'b0) fail("reset synchronizer did not assert at once");
      if (sync_out !== 4'hA) fail("synchronizer not at its reset value");
      repeat (3) @(posedge clk);
      #(100 + round * 200);
      wrap_rst_pin_n = 1'b1;
      release_cycle  = cycle;
      @(posedge clk);
      #(1);
      if (wrap_rst_n !== 1'b0) fail("reset released on the first rising edge");
      @(posedge clk);
      #(1);
      if (wrap_rst_n !== 1'b1 || cycle != release_cycle + 2) begin
        fail("reset not released on the second rising edge");
      end
    end

    // Two-flop synchronizer, each value held for two clocks
    repeat (2) @(posedge clk);
    previous = sync_in;
    for (int i = 0; i < 50; i++) begin
      value = 4'(random_below(16));
      @(negedge clk);
      sync_in = value;
      @(posedge clk);
      #(1);
      if (sync_out !== previous) fail("synchronizer passed its input in one clock");
      @(posedge clk);
      #(1);
      if (sync_out !== value)
        fail($sformatf("synchronizer output %h, expected %h", sync_out, value));
      previous = value;
    end
  endtask

  initial begin
    watchdog_clocks = CycleLimit;
    read_test_args("normal_spacing", 1);
    cfg = CfgDefault.front_end;
    if ($value$plusargs("LOST_CLOCKS=%d", lost_clocks)) cfg.adc_lost_clocks = 8'(lost_clocks);

    reset_pins();
    wrap_rst_pin_n = 1'b1;

    case (test_name)
      "normal_spacing": test_normal_spacing();
      "spacing_edges": test_spacing_edges();
      "burst": test_burst();
      "count_saturation": test_count_saturation();
      "decimation_random": test_decimation_random();
      "adc_lost": test_adc_lost();
      "reset_mid_traffic": test_reset_mid_traffic();
      "sync_wrappers": test_sync_wrappers();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(8);
    if (checked_cycles == 0) fail("no clock was checked");
    finish_test();
  end

endmodule
// verilator coverage_on
