+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
dv/model/bvr_ref_model_pkg.sv
dv/model/bvr_balance_model_pkg.sv
dv/model/bvr_reg_model_pkg.sv
dv/model/bvr_tb_scoreboard.sv
dv/model/tb_model/tb_model.sv
