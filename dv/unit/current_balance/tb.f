+incdir+rtl
+incdir+dv/common
rtl/bvr_pkg.sv
rtl/bvr_rst_sync.sv
rtl/bvr_current_balance.sv
rtl/bvr_load_line.sv
dv/model/bvr_balance_model_pkg.sv
dv/unit/current_balance/tb_current_balance.sv
