+incdir+rtl
rtl/bvr_pkg.sv
rtl/bvr_coef_bank.sv
rtl/bvr_compensator.sv
dv/unit/compensator/tb_compensator.sv
