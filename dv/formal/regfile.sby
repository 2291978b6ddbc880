[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_regfile rtl/bvr_pkg.sv rtl/bvr_regfile.sv dv/formal/bvr_regfile_props.sv
prep -top bvr_regfile

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_regfile.sv rtl/bvr_regfile.sv
dv/formal/bvr_regfile_props.sv dv/formal/bvr_regfile_props.sv
