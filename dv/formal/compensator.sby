[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_compensator rtl/bvr_pkg.sv rtl/bvr_comp_pkg.sv rtl/bvr_comp_derivative.sv rtl/bvr_comp_handback.sv rtl/bvr_comp_pid.sv rtl/bvr_compensator.sv dv/formal/bvr_compensator_props.sv dv/formal/bvr_comp_derivative_props.sv dv/formal/bvr_comp_handback_props.sv
prep -top bvr_compensator
flatten
# The two shared products are cut to free values of their full width, so the
# proof holds for any coefficient, error and derivative
cutpoint w:u_pid.product_q w:u_derivative.product_q
opt_clean

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_comp_pkg.sv rtl/bvr_comp_pkg.sv
rtl/bvr_comp_derivative.sv rtl/bvr_comp_derivative.sv
rtl/bvr_comp_handback.sv rtl/bvr_comp_handback.sv
rtl/bvr_comp_pid.sv rtl/bvr_comp_pid.sv
rtl/bvr_compensator.sv rtl/bvr_compensator.sv
dv/formal/bvr_compensator_props.sv dv/formal/bvr_compensator_props.sv
dv/formal/bvr_comp_derivative_props.sv dv/formal/bvr_comp_derivative_props.sv
dv/formal/bvr_comp_handback_props.sv dv/formal/bvr_comp_handback_props.sv
