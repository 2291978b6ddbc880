// Closed-loop testbench of bvr_top
module tb_top
  import bvr_pkg::*;
#(
    parameter bit PHASE_MGMT = 1'b1,
    parameter bit TELEMETRY_AVG = 1'b1
);

  // Delays are in ps (default time unit)
  localparam int HalfPeriodPs = 1302;
  localparam real ClockSeconds = 2.604e-9;
  localparam real AdcLsb = 0.625e-3;
  localparam int ClocksPerUs = 384;
  localparam int ClocksPerCycle = CarrierCounts;
  localparam int OvLevel = CfgDefault.prot.ov_level;
  localparam int OvClearLevel = CfgDefault.prot.ov_clear_level;
  localparam int UvLevel = CfgDefault.prot.uv_level;
  localparam int UMin = CfgDefault.comp.u_min;
  localparam int UMax = CfgDefault.comp.u_max;
  localparam i2c_addr_t I2cAddress = 7'h2a;

  // Pins
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic en = 1'b0;
  logic err_valid;
  logic signed [ErrW-1:0] err_data;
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

  // The scoreboard and the PWM monitor see the first reset of a run one clock
  // late. From a random initial state the synchronized reset can already
  // read 0, and Verilator applies an asynchronous reset only on an edge, so
  // the flops then take their reset values at the first clock edge.
  bit first_edge_seen = 1'b0;
  logic checker_rst_n;

  always @(posedge clk) first_edge_seen <= 1'b1;
  assign checker_rst_n = rst_n || !first_edge_seen;

  bvr_top #(
      .PHASE_MGMT(PHASE_MGMT),
      .TELEMETRY_AVG(TELEMETRY_AVG)
  ) u_dut (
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

  // I2C controller on the wired-AND bus
  bvr_tb_i2c_ctrl u_i2c (
      .rst_ni  (rst_n),
      .scl_oe_i(scl_oe),
      .sda_oe_i(sda_oe),
      .scl_o   (scl),
      .sda_o   (sda)
  );

  // Plant and sensors
  bvr_tb_plant u_plant (
      .clk_i   (clk),
      .pwm_i   (pwm),
      .pwm_oe_i(pwm_oe)
  );

  logic adc_valid;
  logic [ErrW-1:0] adc_data;

  bvr_tb_adc u_adc (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .vref_i     (vref),
      .vout_i     (u_plant.vout),
      .err_valid_o(adc_valid),
      .err_data_o (adc_data)
  );

  logic [NumPhases-1:0] sense_valid;
  logic [NumPhases-1:0][IsenseW-1:0] sense_data;

  bvr_tb_isense u_isense (
      .clk_i         (clk),
      .pwm_i         (u_plant.override_on ? u_plant.override_pwm : pwm),
      .pwm_oe_i      (u_plant.override_on ? u_plant.override_oe : pwm_oe),
      .il_i          (u_plant.il),
      .isense_valid_o(sense_valid),
      .isense_data_o (sense_data)
  );

  // Direct pin drive, used for samples in chosen clocks
  bit direct_err = 1'b0;
  logic direct_err_valid = 1'b0;
  logic signed [ErrW-1:0] direct_err_data = '0;
  bit direct_isense = 1'b0;
  logic [NumPhases-1:0] direct_isense_valid = '0;
  logic [NumPhases-1:0][IsenseW-1:0] direct_isense_data = '0;

  assign err_valid = direct_err ? direct_err_valid : adc_valid;
  assign err_data = direct_err ? direct_err_data : adc_data;
  assign isense_valid = direct_isense ? direct_isense_valid : sense_valid;
  assign isense_data = direct_isense ? direct_isense_data : sense_data;

  // Fast-response mode at the DPWM input (observation point)
  fast_mode_e fast_mode;
  assign fast_mode = u_dut.u_fast_seq.mode_o;

  // Checkers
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
      .mode_i  (fast_mode)
  );

  bvr_tb_scoreboard u_scoreboard (
      .clk_i       (clk),
      .rst_ni      (checker_rst_n),
      .err_valid_i (err_valid),
      .err_data_i  (err_data),
      .raw_valid_i (u_dut.u_front_end.raw_valid_o),
      .raw_data_i  (u_dut.u_front_end.raw_data_o),
      .dec_valid_i (u_dut.u_front_end.dec_valid_o),
      .dec_data_i  (u_dut.u_front_end.dec_data_o),
      .x_valid_i   (u_dut.u_compensator.x_valid_i),
      .x_data_i    (u_dut.u_compensator.x_data_i),
      .run_i       (u_dut.u_compensator.run_i),
      .hold_i      (u_dut.u_compensator.hold_i),
      .bank_i      (u_dut.u_compensator.active_bank_i),
      .vref_i      (u_dut.u_compensator.vref_i),
      .duty_valid_i(u_dut.u_compensator.duty_valid_o),
      .duty_i      (u_dut.u_compensator.duty_o),
      .cycle_start_i (u_dut.u_compensator.cycle_start_i),
      .active_count_i(u_dut.u_compensator.active_count_i),
      .scl_i       (scl),
      .sda_i       (sda),
      .scl_oe_i    (scl_oe),
      .i2c_addr_i  (I2cAddress),

      .detect_cfg_i           (u_dut.u_step_detector.cfg_i),
      .fast_cfg_i             (u_dut.u_fast_seq.cfg_i),
      .populated_i            (u_dut.u_fast_seq.populated_i),
      .armed_i                (u_dut.u_fast_seq.armed_i),
      .d_valid_i              (u_dut.u_step_detector.d_valid_o),
      .d_i                    (u_dut.u_step_detector.d_o),
      .sample_valid_i         (u_dut.u_step_detector.sample_valid_o),
      .sample_step_i          (u_dut.u_step_detector.sample_o.step_event),
      .sample_release_i       (u_dut.u_step_detector.sample_o.release_event),
      .sample_relock_i        (u_dut.u_step_detector.sample_o.relock),
      .sample_step_return_i   (u_dut.u_step_detector.sample_o.step_return),
      .sample_release_return_i(u_dut.u_step_detector.sample_o.release_return),
      .sample_sum_i           (u_dut.u_step_detector.sample_o.sum),
      .sample_past_i          (u_dut.u_step_detector.sample_o.past),
      .sample_slope_i         (u_dut.u_step_detector.sample_o.slope),
      .status_d_i             (u_dut.u_step_detector.status_o.d),
      .status_filled_i        (u_dut.u_step_detector.status_o.filled),
      .mode_i                 (u_dut.u_fast_seq.mode_o),
      .fast_hold_i            (u_dut.u_fast_seq.hold_o),
      .lockout_i              (u_dut.u_fast_seq.status_o.lockout),
      .step_count_i           (u_dut.u_fast_seq.status_o.step_count),
      .release_count_i        (u_dut.u_fast_seq.status_o.release_count)
  );

  tb_top_invariants u_invariants (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .pwm_i       (pwm),
      .fault_i     (fault),
      .x_valid_i   (u_dut.u_compensator.x_valid_i),
      .run_i       (u_dut.u_compensator.run_i),
      .hold_i      (u_dut.u_compensator.hold_i),
      .bank_i      (u_dut.u_compensator.active_bank_i),
      .duty_valid_i(u_dut.u_compensator.duty_valid_o),
      .duty_i      (u_dut.u_compensator.duty_o),
      .mode_i      (u_dut.u_fast_seq.mode_o)
  );

  // Observation points
  seq_status_t seq_status;
  prot_status_t prot_status;
  logic raw_valid;
  logic signed [ErrW-1:0] raw_data;
  logic duty_valid;
  duty_t duty;

  assign seq_status = u_dut.u_power_seq.status_o;
  assign prot_status = u_dut.u_protection.status_o;
  assign raw_valid = u_dut.u_front_end.raw_valid_o;
  assign raw_data = u_dut.u_front_end.raw_data_o;
  assign duty_valid = u_dut.u_compensator.duty_valid_o;
  assign duty = u_dut.u_compensator.duty_o;

  // Every task of the files below is compiled once, out of line, rather than at
  // every call. Verilator reports such a task as IMPURE when it uses module
  // variables, so the warning is waived for them.
  // verilator lint_off IMPURE
  `include "tb_top_checks.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_regs.svh"
  `include "tb_top_balance.svh"
  `include "tb_top_fast.svh"
  `include "tb_top_repetitive.svh"
  `include "tb_top_whole.svh"
  `include "tb_top_release.svh"
  `include "tb_top_loop.svh"
  `include "tb_top_vid_rise.svh"
  `include "tb_top_rise.svh"

  // Phase current band, from the plant and the observation points
  tb_top_band u_band (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .il_i                  (u_plant.il),
      .cycle_start_i         (dpwm_cycle_start),
      .active_i              (u_dut.u_dpwm.active_count_i),
      .switching_i           (dpwm_switching),
      .state_i               (seq_status.state),
      .mode_i                (u_dut.u_fast_seq.mode_o),
      .lockout_i             (u_dut.u_fast_seq.status_o.lockout),
      .dropping_i            (u_dut.u_current_balance.dropping_i),
      .fault_i               (fault),
      .latched_i             (prot_status.latched),
      .load_source_i         (u_plant.load_source),
      .load_resistance_i     (u_plant.load_resistance),
      .force_on_i            (u_plant.force_on),
      .overcurrent_expected_i(overcurrent_expected)
  );

  // Test selection
  initial begin
    string name;
    int unsigned seed;
    int unsigned adc_phase;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "soft_start";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    test_seed = seed;
    rng_state = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
    void'(random_range(1));
    u_adc.seed_noise(seed);
    if ($value$plusargs("ADC_PHASE=%d", adc_phase)) u_adc.strobe_phase = adc_phase % SampleSpacing;
    $display("tb_top: test %s, seed %0d, PHASE_MGMT %0d, TELEMETRY_AVG %0d", test_name, seed,
             PHASE_MGMT, TELEMETRY_AVG);

    run_test(test_name);
    finish_test();
  end

endmodule
