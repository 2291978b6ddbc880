+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_rst_sync.sv
rtl/bvr_ref_gen.sv
dv/coverage/bvr_cov_ref_gen.sv
dv/unit/ref_gen/tb_ref_gen.sv
