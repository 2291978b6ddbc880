+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_comp_pkg.sv
rtl/bvr_coef_bank.sv
rtl/bvr_comp_derivative.sv
rtl/bvr_comp_handback.sv
rtl/bvr_comp_pid.sv
rtl/bvr_compensator.sv
dv/coverage/bvr_cov_coef_bank.sv
dv/coverage/bvr_cov_compensator.sv
dv/model/bvr_ref_model_pkg.sv
dv/unit/compensator/tb_compensator.sv
dv/formal/bvr_compensator_props.sv
dv/formal/bvr_comp_derivative_props.sv
dv/formal/bvr_comp_handback_props.sv
