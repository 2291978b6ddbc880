[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top bvr_phase_mgr rtl/bvr_pkg.sv rtl/bvr_phase_mgr.sv dv/formal/bvr_phase_mgr_props.sv
prep -top bvr_phase_mgr

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_phase_mgr.sv rtl/bvr_phase_mgr.sv
dv/formal/bvr_phase_mgr_props.sv dv/formal/bvr_phase_mgr_props.sv
