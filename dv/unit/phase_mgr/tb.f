+incdir+rtl
+incdir+dv/common
+incdir+dv/unit/phase_mgr
rtl/bvr_pkg.sv
rtl/bvr_phase_mgr.sv
dv/coverage/bvr_cov_phase_mgr.sv
dv/model/bvr_balance_model_pkg.sv
dv/unit/phase_mgr/tb_phase_mgr.sv
dv/formal/bvr_phase_mgr_props.sv
