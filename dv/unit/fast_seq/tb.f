+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_fast_seq.sv
dv/coverage/bvr_cov_fast_seq.sv
dv/model/bvr_ref_model_pkg.sv
dv/unit/fast_seq/tb_fast_seq.sv
dv/formal/bvr_fast_seq_props.sv
