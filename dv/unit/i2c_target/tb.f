+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_sync.sv
rtl/bvr_i2c_filter.sv
rtl/bvr_i2c_target.sv
dv/coverage/bvr_cov_i2c_target.sv
dv/common/bvr_tb_i2c_ctrl.sv
dv/unit/i2c_target/tb_i2c_target.sv
dv/formal/bvr_i2c_target_props.sv
dv/formal/bvr_i2c_filter_props.sv
