-f rtl/bvr.f
+incdir+dv/top
dv/model/bvr_ref_model_pkg.sv
dv/model/bvr_balance_model_pkg.sv
dv/model/bvr_reg_model_pkg.sv
dv/model/bvr_tb_scoreboard.sv
dv/top/bvr_tb_plant.sv
dv/top/bvr_tb_adc.sv
dv/top/bvr_tb_isense.sv
dv/top/bvr_tb_pwm_monitor.sv
dv/top/tb_top_invariants.sv
dv/common/bvr_tb_i2c_ctrl.sv
dv/top/tb_top.sv
