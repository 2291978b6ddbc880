[tasks]
sum
range

[options]
sum: mode bmc
sum: depth 40
range: mode prove
range: depth 8

[engines]
smtbmc yices

[script]
sum: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SUM -I rtl --top bvr_step_detector rtl/bvr_pkg.sv rtl/bvr_step_detector.sv dv/formal/bvr_step_detector_props.sv
range: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_RANGE -I rtl --top bvr_step_detector rtl/bvr_pkg.sv rtl/bvr_step_detector.sv dv/formal/bvr_step_detector_props.sv
prep -top bvr_step_detector
# Every 12-bit value can leave the clamp of stage 3, so the stage-3 sample is
# cut to a free value to keep the reference prediction out of the sum proof
cutpoint w:s3_x_q
opt_clean

[files]
rtl/bvr_pkg.sv rtl/bvr_pkg.sv
rtl/bvr_assert.svh rtl/bvr_assert.svh
rtl/bvr_step_detector.sv rtl/bvr_step_detector.sv
dv/formal/bvr_step_detector_props.sv dv/formal/bvr_step_detector_props.sv
