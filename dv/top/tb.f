-f rtl/bvr.f
dv/coverage/bvr_cov_coef_bank.sv
dv/coverage/bvr_cov_compensator.sv
dv/coverage/bvr_cov_protection.sv
dv/coverage/bvr_cov_dpwm_channel.sv
dv/coverage/bvr_cov_phase_mgr.sv
dv/coverage/bvr_cov_step_detector.sv
dv/coverage/bvr_cov_fast_seq.sv
dv/coverage/bvr_cov_i2c_target.sv
dv/coverage/bvr_cov_regfile.sv
dv/coverage/bvr_cov_front_end.sv
dv/coverage/bvr_cov_power_seq.sv
dv/coverage/bvr_cov_ref_gen.sv
+incdir+dv/top
dv/model/bvr_ref_model_pkg.sv
dv/model/bvr_balance_model_pkg.sv
dv/model/bvr_reg_model_pkg.sv
dv/model/bvr_tb_scoreboard.sv
dv/unit/dpwm/tb_dpwm_model.sv
dv/top/bvr_tb_plant.sv
dv/top/bvr_tb_adc.sv
dv/top/bvr_tb_isense.sv
dv/top/bvr_tb_pwm_monitor.sv
dv/top/tb_top_invariants.sv
dv/top/tb_top_band.sv
dv/common/bvr_tb_i2c_ctrl.sv
dv/top/tb_top.sv
