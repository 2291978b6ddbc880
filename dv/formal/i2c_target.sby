[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_i2c_target rtl/bvr_pkg.sv rtl/bvr_sync.sv rtl/bvr_i2c_filter.sv rtl/bvr_i2c_target.sv dv/formal/bvr_i2c_target_props.sv
prep -top bvr_i2c_target

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_sync.sv rtl/bvr_sync.sv
rtl/bvr_i2c_filter.sv rtl/bvr_i2c_filter.sv
rtl/bvr_i2c_target.sv rtl/bvr_i2c_target.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
dv/formal/bvr_i2c_target_props.sv dv/formal/bvr_i2c_target_props.sv
