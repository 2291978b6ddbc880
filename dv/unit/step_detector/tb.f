+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_step_detector.sv
dv/coverage/bvr_cov_step_detector.sv
dv/model/bvr_ref_model_pkg.sv
dv/unit/step_detector/tb_step_detector.sv
dv/formal/bvr_step_detector_props.sv
