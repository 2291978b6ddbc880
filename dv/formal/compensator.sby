[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_compensator rtl/bvr_pkg.sv rtl/bvr_compensator.sv dv/formal/bvr_compensator_props.sv
prep -top bvr_compensator
# The five stage-1 products are cut to free values of their full width, so
# the proof holds for any coefficient, error and derivative
cutpoint w:s2_proportional_product_q w:s2_integral_product_q w:s2_difference_product_q w:s2_filter_product_q w:s2_feedforward_product_q
opt_clean

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_compensator.sv rtl/bvr_compensator.sv
dv/formal/bvr_compensator_props.sv dv/formal/bvr_compensator_props.sv
