// Bourges-VRC eight-phase buck controller
module bvr_top
  import bvr_pkg::*;
#(
    parameter bit PHASE_MGMT = 1'b1,
    parameter bit TELEMETRY_AVG = 1'b1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          en_i,
    input  logic          err_valid_i,
    input  err_t          err_data_i,
    input  phase_mask_t   isense_valid_i,
    input  isense_array_t isense_data_i,
    output vref_t         vref_o,
    output phase_mask_t   pwm_o,
    output phase_mask_t   pwm_oe_o,
    input  logic          scl_i,
    input  logic          sda_i,
    output logic          scl_oe_o,
    output logic          sda_oe_o,
    input  i2c_addr_t     i2c_addr_i,
    output logic          pgood_o,
    output logic          fault_o
);

  `include "bvr_assert.svh"

  logic rst_sync_n;
  logic en_sync;

  bvr_cfg_t cfg;

  logic raw_valid;
  err_t raw_data;
  logic dec_valid;
  dec_t dec_data;
  logic adc_lost;
  front_end_status_t front_end_status;

  logic cycle_start;
  phase_mask_t phase_start;
  phase_mask_t phase_driven;
  logic swap_req;
  logic coef_wr_valid;
  coef_write_t coef_wr;
  logic coef_wr_done;
  logic coef_wr_refused;
  logic active_bank;
  pid_coef_t [1:0] bank_coef;

  logic comp_run;
  logic comp_hold;
  logic duty_valid;
  duty_t duty;
  comp_status_t comp_status;

  ref_cmd_e ref_cmd;
  avp_t avp_offset;
  vref_t vref;
  ref_status_t ref_status;
  logic vid_rise;

  logic switching;
  logic ov_arm;
  logic uv_arm;
  logic fault_clear_req;
  logic fault_clear_cmd;
  logic pgood;
  seq_status_t seq_status;

  logic fault;
  logic fault_hold_low;
  prot_status_t prot_status;

  logic fast_armed;
  logic detect_d_valid;
  detect_t detect_d;
  logic detect_sample_valid;
  detect_sample_t detect_sample;
  detect_status_t detect_status;
  fast_mode_e fast_mode;
  logic fast_set_all;
  logic fast_freeze;
  fast_status_t fast_status;

  trim_array_t trims;
  isense_array_t isense_latest;
  isense_sum_t total;
  logic total_valid;
  balance_status_t balance_status;
  load_line_status_t load_line_status;
  phase_count_t active_count;
  logic dropping;
  phase_status_t phase_status;

  logic reg_req_valid;
  reg_req_t reg_req;
  logic reg_rsp_valid;
  reg_rsp_t reg_rsp;
  telemetry_t telemetry;

  // Reset and pin synchronizers
  bvr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  bvr_sync #(
      .Width(1),
      .ResetValue(1'b0)
  ) u_en_sync (
      .clk_i (clk_i),
      .rst_ni(rst_sync_n),
      .d_i   (en_i),
      .q_o   (en_sync)
  );

  // Register access
  bvr_i2c_target u_i2c_target (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .scl_i      (scl_i),
      .sda_i      (sda_i),
      .scl_oe_o   (scl_oe_o),
      .sda_oe_o   (sda_oe_o),
      .addr_i     (i2c_addr_i),
      .req_valid_o(reg_req_valid),
      .req_o      (reg_req),
      .rsp_valid_i(reg_rsp_valid),
      .rsp_i      (reg_rsp)
  );

  bvr_regfile u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .req_valid_i       (reg_req_valid),
      .req_i             (reg_req),
      .rsp_valid_o       (reg_rsp_valid),
      .rsp_o             (reg_rsp),
      .cfg_o             (cfg),
      .swap_req_o        (swap_req),
      .coef_wr_valid_o   (coef_wr_valid),
      .coef_wr_o         (coef_wr),
      .coef_wr_done_i    (coef_wr_done),
      .coef_wr_refused_i (coef_wr_refused),
      .active_bank_i     (active_bank),
      .bank_coef_i       (bank_coef),
      .fault_clear_o     (fault_clear_cmd),
      .front_end_status_i(front_end_status),
      .comp_status_i     (comp_status),
      .ref_status_i      (ref_status),
      .seq_status_i      (seq_status),
      .prot_status_i     (prot_status),
      .detect_status_i   (detect_status),
      .fast_status_i     (fast_status),
      .balance_status_i  (balance_status),
      .load_line_status_i(load_line_status),
      .phase_status_i    (phase_status),
      .telemetry_i       (telemetry)
  );

  bvr_front_end u_front_end (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .cfg_i      (cfg.front_end),
      .err_valid_i(err_valid_i),
      .err_data_i (err_data_i),
      .raw_valid_o(raw_valid),
      .raw_data_o (raw_data),
      .dec_valid_o(dec_valid),
      .dec_data_o (dec_data),
      .adc_lost_o (adc_lost),
      .status_o   (front_end_status)
  );

  bvr_coef_bank u_coef_bank (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .cycle_start_i    (cycle_start),
      .swap_req_i       (swap_req),
      .coef_wr_valid_i  (coef_wr_valid),
      .coef_wr_i        (coef_wr),
      .coef_wr_done_o   (coef_wr_done),
      .coef_wr_refused_o(coef_wr_refused),
      .active_bank_o    (active_bank),
      .bank_coef_o      (bank_coef)
  );

  bvr_compensator u_compensator (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_i         (cfg.comp),
      .bank_coef_i   (bank_coef),
      .active_bank_i (active_bank),
      .cycle_start_i (cycle_start),
      .active_count_i(active_count),
      .x_valid_i     (dec_valid),
      .x_data_i      (dec_data),
      .run_i         (comp_run),
      .hold_i        (comp_hold),
      .vref_i        (vref),
      .duty_valid_o  (duty_valid),
      .duty_o        (duty),
      .status_o      (comp_status)
  );

  bvr_ref_gen u_ref_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .cfg_i       (cfg.ref_gen),
      .cmd_i       (ref_cmd),
      .avp_offset_i(avp_offset),
      .vref_o      (vref),
      .status_o    (ref_status),
      .vid_rise_o  (vid_rise)
  );

  bvr_power_seq u_power_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .cfg_i            (cfg.seq),
      .ov_level_i       (cfg.prot.ov_level),
      .en_i             (en_sync),
      .raw_valid_i      (raw_valid),
      .raw_data_i       (raw_data),
      .ref_status_i     (ref_status),
      .fault_i          (fault),
      .duty_valid_i     (duty_valid),
      .ref_cmd_o        (ref_cmd),
      .comp_run_o       (comp_run),
      .switching_o      (switching),
      .ov_arm_o         (ov_arm),
      .uv_arm_o         (uv_arm),
      .fault_clear_req_o(fault_clear_req),
      .pgood_o          (pgood),
      .status_o         (seq_status)
  );

  bvr_protection u_protection (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_i         (cfg.prot),
      .raw_valid_i   (raw_valid),
      .raw_data_i    (raw_data),
      .isense_valid_i(isense_valid_i),
      .isense_data_i (isense_data_i),
      .phase_driven_i(phase_driven),
      .ov_arm_i      (ov_arm),
      .uv_arm_i      (uv_arm),
      .adc_lost_i    (adc_lost),
      .clear_req_i   (fault_clear_req),
      .clear_cmd_i   (fault_clear_cmd),
      .fault_o       (fault),
      .hold_low_o    (fault_hold_low),
      .status_o      (prot_status)
  );

  // Fast response, armed in ON with no fault latched
  assign fast_armed = seq_status.state == SEQ_ON && !fault;

  bvr_step_detector u_step_detector (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_i         (cfg.detect),
      .raw_valid_i   (raw_valid),
      .raw_data_i    (raw_data),
      .vref_i        (vref),
      .armed_i       (fast_armed),
      .d_valid_o     (detect_d_valid),
      .d_o           (detect_d),
      .sample_valid_o(detect_sample_valid),
      .sample_o      (detect_sample),
      .status_o      (detect_status)
  );

  bvr_fast_seq u_fast_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_i         (cfg.fast),
      .armed_i       (fast_armed),
      .populated_i   (cfg.dpwm.populated),
      .sample_valid_i(detect_sample_valid),
      .sample_i      (detect_sample),
      .mode_o        (fast_mode),
      .hold_o        (comp_hold),
      .set_all_o     (fast_set_all),
      .freeze_o      (fast_freeze),
      .status_o      (fast_status)
  );

  bvr_dpwm u_dpwm (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_i         (cfg.dpwm),
      .duty_valid_i  (duty_valid),
      .duty_i        (duty),
      .trim_i        (trims),
      .active_count_i(active_count),
      .mode_i        (fast_mode),
      .switching_i   (switching),
      .fault_i       (fault),
      .hold_low_i    (fault_hold_low),
      .pwm_o         (pwm_o),
      .pwm_oe_o      (pwm_oe_o),
      .cycle_start_o (cycle_start),
      .phase_start_o (phase_start),
      .driven_o      (phase_driven)
  );

  // Current balance and load line. The balance holds only while STEP or RELEASE drives the pins,
  // because under repeated steps the lockouts alone cover nearly every cycle start.
  bvr_current_balance u_current_balance (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .cfg_i          (cfg.balance),
      .seq_state_i    (seq_status.state),
      .cycle_start_i  (cycle_start),
      .isense_valid_i (isense_valid_i),
      .isense_data_i  (isense_data_i),
      .driven_i       (phase_driven),
      .active_count_i (active_count),
      .dropping_i     (dropping),
      .freeze_i       (comp_hold),
      .isense_latest_o(isense_latest),
      .total_o        (total),
      .total_valid_o  (total_valid),
      .trims_o        (trims),
      .status_o       (balance_status)
  );

  bvr_load_line u_load_line (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .cfg_i        (cfg.load_line),
      .total_valid_i(total_valid),
      .total_i      (total),
      .avp_offset_o (avp_offset),
      .status_o     (load_line_status)
  );

  // Phase manager, or every populated phase in the stripped builds
  if (PHASE_MGMT) begin : g_phase_mgr
    bvr_phase_mgr u_phase_mgr (
        .clk_i         (clk_i),
        .rst_ni        (rst_sync_n),
        .cfg_i         (cfg.phase),
        .populated_i   (cfg.dpwm.populated),
        .seq_state_i   (seq_status.state),
        .cycle_start_i (cycle_start),
        .total_valid_i (total_valid),
        .total_i       (total),
        .isense_valid_i(isense_valid_i),
        .isense_data_i (isense_data_i),
        .set_all_i     (fast_set_all),
        .freeze_i      (fast_freeze),
        .vid_rise_i    (vid_rise),
        .duty_valid_i  (duty_valid),
        .duty_i        (duty),
        .vref_i        (vref),
        .kff_i         (cfg.comp.kff),
        .fast_enable_i (cfg.fast.enable),
        .active_count_o(active_count),
        .dropping_o    (dropping),
        .status_o      (phase_status)
    );
  end else begin : g_no_phase_mgr
    logic unused_set_all;

    assign active_count = cfg.dpwm.populated;
    assign dropping = 1'b0;
    assign phase_status = '{active: cfg.dpwm.populated, dropping: 1'b0};
    assign unused_set_all = ^{fast_set_all, fast_freeze, vid_rise, cfg.phase};
  end

  bvr_telemetry #(
      .Average(TELEMETRY_AVG)
  ) u_telemetry (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .cfg_i          (cfg.telemetry),
      .raw_valid_i    (raw_valid),
      .raw_data_i     (raw_data),
      .vref_i         (vref),
      .isense_latest_i(isense_latest),
      .total_valid_i  (total_valid),
      .total_i        (total),
      .duty_valid_i   (duty_valid),
      .duty_i         (duty),
      .active_count_i (active_count),
      .telemetry_o    (telemetry)
  );

  // Pin registers
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      vref_o  <= '0;
      pgood_o <= 1'b0;
      fault_o <= 1'b0;
    end else begin
      vref_o  <= vref;
      pgood_o <= pgood;
      fault_o <= fault;
    end
  end

  // Outputs read only by the testbench
  logic unused_outputs;
  assign unused_outputs = ^{phase_start, detect_d_valid, detect_d};

  `BVR_ASSERT_KNOWN(a_pwm_oe_known, pwm_oe_o, clk_i, rst_sync_n)
  `BVR_ASSERT_KNOWN(a_pwm_known, pwm_o & pwm_oe_o, clk_i, rst_sync_n)
  `BVR_ASSERT(a_fault_no_pgood, !(fault_o && pgood_o), clk_i, rst_sync_n)

endmodule
