[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_fast_seq rtl/bvr_pkg.sv rtl/bvr_fast_seq.sv dv/formal/bvr_fast_seq_props.sv
prep -top bvr_fast_seq
# The STEP length only decides when a STEP may end early, so the two sizing
# products are cut to free values of their full width to keep multipliers out
cutpoint w:s2_jump_product_q w:s2_slope_product_q
opt_clean

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_fast_seq.sv rtl/bvr_fast_seq.sv
dv/formal/bvr_fast_seq_props.sv dv/formal/bvr_fast_seq_props.sv
