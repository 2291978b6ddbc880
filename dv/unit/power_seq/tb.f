+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_power_seq.sv
dv/coverage/bvr_cov_power_seq.sv
dv/unit/power_seq/tb_power_seq.sv
