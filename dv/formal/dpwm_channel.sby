[tasks]
pulse
cycle

[options]
mode prove
pulse: depth 4
cycle: depth 8

[engines]
smtbmc yices

[script]
pulse: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PULSE -I rtl --top bvr_dpwm_channel rtl/bvr_pkg.sv rtl/bvr_dpwm_channel.sv dv/formal/bvr_dpwm_channel_props.sv
cycle: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_CYCLE -I rtl --top bvr_dpwm_channel rtl/bvr_pkg.sv rtl/bvr_dpwm_channel.sv dv/formal/bvr_dpwm_channel_props.sv
prep -top bvr_dpwm_channel

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_dpwm_channel.sv rtl/bvr_dpwm_channel.sv
dv/formal/bvr_dpwm_channel_props.sv dv/formal/bvr_dpwm_channel_props.sv
