+incdir+rtl
rtl/bvr_pkg.sv
rtl/bvr_sync.sv
rtl/bvr_rst_sync.sv
rtl/bvr_front_end.sv
rtl/bvr_coef_bank.sv
rtl/bvr_compensator.sv
rtl/bvr_ref_gen.sv
rtl/bvr_power_seq.sv
rtl/bvr_protection.sv
rtl/bvr_dpwm_channel.sv
rtl/bvr_dpwm.sv
rtl/bvr_current_balance.sv
rtl/bvr_load_line.sv
rtl/bvr_phase_mgr.sv
rtl/bvr_top.sv
