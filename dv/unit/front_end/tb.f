+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_sync.sv
rtl/bvr_rst_sync.sv
rtl/bvr_front_end.sv
dv/coverage/bvr_cov_front_end.sv
dv/unit/front_end/tb_front_end.sv
