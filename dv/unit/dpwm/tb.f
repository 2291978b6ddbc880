+incdir+rtl
+incdir+dv/common
+incdir+dv/unit/dpwm
rtl/bvr_pkg.sv
rtl/bvr_dpwm_channel.sv
rtl/bvr_dpwm_ripple.sv
rtl/bvr_dpwm.sv
dv/coverage/bvr_cov_dpwm_channel.sv
dv/coverage/bvr_cov_dpwm_ripple.sv
dv/unit/dpwm/tb_dpwm_model.sv
dv/unit/dpwm/tb_dpwm.sv
dv/formal/bvr_dpwm_channel_props.sv
