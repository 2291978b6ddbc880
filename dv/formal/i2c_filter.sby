[options]
mode prove
depth 26

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_i2c_filter rtl/bvr_sync.sv rtl/bvr_i2c_filter.sv dv/formal/bvr_i2c_filter_props.sv
prep -top bvr_i2c_filter

[files]
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_sync.sv rtl/bvr_sync.sv
rtl/bvr_i2c_filter.sv rtl/bvr_i2c_filter.sv
dv/formal/bvr_i2c_filter_props.sv dv/formal/bvr_i2c_filter_props.sv
