rtl/spt_pkg.sv
dv/model/spt_lp_model_pkg.sv
dv/lp_tb/tb_lp_model_selftest.sv
