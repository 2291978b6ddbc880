+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_protection.sv
dv/coverage/bvr_cov_protection.sv
dv/unit/protection/tb_protection.sv
