+incdir+rtl
rtl/bvr_pkg.sv
rtl/bvr_sync.sv
rtl/bvr_rst_sync.sv
rtl/bvr_front_end.sv
rtl/bvr_coef_bank.sv
rtl/bvr_comp_pkg.sv
rtl/bvr_comp_derivative.sv
rtl/bvr_comp_handback.sv
rtl/bvr_comp_pid.sv
rtl/bvr_compensator.sv
rtl/bvr_ref_gen.sv
rtl/bvr_power_seq.sv
rtl/bvr_protection.sv
rtl/bvr_dpwm_channel.sv
rtl/bvr_dpwm_ripple.sv
rtl/bvr_dpwm.sv
rtl/bvr_current_balance.sv
rtl/bvr_load_line.sv
rtl/bvr_phase_mgr.sv
rtl/bvr_step_detector.sv
rtl/bvr_fast_seq.sv
rtl/bvr_i2c_filter.sv
rtl/bvr_i2c_target.sv
rtl/bvr_telemetry_channel.sv
rtl/bvr_telemetry.sv
rtl/bvr_regfile.sv
rtl/bvr_top.sv
