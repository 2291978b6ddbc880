+incdir+rtl
+incdir+dv/common
+incdir+dv/unit/regfile
rtl/bvr_pkg.sv
rtl/bvr_coef_bank.sv
rtl/bvr_protection.sv
rtl/bvr_telemetry_channel.sv
rtl/bvr_telemetry.sv
rtl/bvr_regfile.sv
dv/coverage/bvr_cov_coef_bank.sv
dv/coverage/bvr_cov_protection.sv
dv/coverage/bvr_cov_regfile.sv
dv/unit/regfile/tb_regfile.sv
dv/formal/bvr_regfile_props.sv
