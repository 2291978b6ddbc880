// Unit testbench of bvr_dpwm
`timescale 1ns / 1ps

// Left out of line coverage, which is reported for the RTL only
// verilator coverage_off
module tb_dpwm;

  import bvr_pkg::*;

  localparam bit StopAtFirstFailure = 1'b1;
  localparam int Period = 512;
  localparam int Lead = 4;
  localparam int StrobeSpacing = 64;
  localparam int SlotClocks = 64;
  localparam int DefaultWatchdog = 3_000_000;

  int clock_count;

  logic clk;
  logic rst_n;
  dpwm_cfg_t cfg;
  logic duty_valid;
  duty_t duty;
  trim_array_t trim;
  phase_count_t active_count;
  fast_mode_e mode;
  logic switching;
  logic fault;
  logic hold_low;
  phase_mask_t pwm;
  phase_mask_t pwm_oe;
  logic cycle_start;
  phase_mask_t phase_start;
  phase_mask_t driven;

  phase_mask_t model_pwm;
  phase_mask_t model_oe;
  phase_mask_t model_phase_start;
  logic model_cycle_start;
  duty_t model_duty;

  bvr_dpwm dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .duty_valid_i  (duty_valid),
      .duty_i        (duty),
      .trim_i        (trim),
      .active_count_i(active_count),
      .mode_i        (mode),
      .switching_i   (switching),
      .fault_i       (fault),
      .hold_low_i    (hold_low),
      .pwm_o         (pwm),
      .pwm_oe_o      (pwm_oe),
      .cycle_start_o (cycle_start),
      .phase_start_o (phase_start),
      .driven_o      (driven)
  );

  tb_dpwm_model model (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .duty_valid   (duty_valid),
      .duty         (duty),
      .trim         (trim),
      .active_count (active_count),
      .mode         (mode),
      .switching    (switching),
      .fault        (fault),
      .hold_low     (hold_low),
      .pwm          (model_pwm),
      .oe           (model_oe),
      .phase_start  (model_phase_start),
      .cycle_start  (model_cycle_start),
      .duty_register(model_duty)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Failures give the clock from reset, as the trace window does
  `define BVR_TB_CLOCK clock_count
  `include "bvr_tb_report.svh"
  `include "tb_dpwm_checks.svh"
  `include "tb_dpwm_tests.svh"

  initial begin
    read_test_args("interleave", 1);
    if (!$value$plusargs("WATCHDOG=%d", watchdog_clocks)) watchdog_clocks = DefaultWatchdog;
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    void'($urandom(seed));
    rst_n = 1'b0;
    set_idle_inputs();
    repeat (3) @(negedge clk);

    case (test_name)
      "interleave": test_interleave();
      "dither": test_dither();
      "clamp_edges", "clamp_edges_wide": test_clamp_edges();
      "min_times", "min_times_seed2": test_min_times();
      "count_change": test_count_change();
      "fault": test_fault();
      "fast_modes": test_fast_modes();
      "step_guard": test_step_guard();
      "step_guard_example": test_step_guard_example();
      "credit_example": test_credit_example();
      "credit_repay": test_credit_repay();
      "credit_zero_sum": test_credit_zero_sum();
      "credit_double_exit": test_credit_double_exit();
      "credit_exits": test_credit_exits();
      "switching": test_switching();
      "reset": test_reset();
      "random", "random_seed2", "random_seed3": test_random();
      "ripple_example": test_ripple_example();
      "ripple_reseed": test_ripple_reseed();
      "ripple_stop": test_ripple_stop();
      "ripple_freeze": test_ripple_freeze();
      "ripple_slot": test_ripple_slot();
      "ripple_saturation": test_ripple_saturation();
      "ripple_bypass": test_ripple_bypass();
      "ripple_rate": test_ripple_rate();
      "ripple_rate_fast": test_ripple_rate_fast();
      "ripple_rate_change": test_ripple_rate_change();
      "ripple_random", "ripple_random_seed2": test_ripple_random();
      "average_example": test_average_example();
      "average_count": test_average_count();
      "average_fast": test_average_fast();
      "average_switching": test_average_switching();
      "average_bounds": test_average_bounds();
      "average_random": begin
        pair_focus = 1'b1;
        test_ripple_random();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d clocks simulated", clocks_run);
    finish_test();
  end

endmodule
// verilator coverage_on
