rtl/spt_pkg.sv
dv/model/spt_eng_model_pkg.sv
dv/eng_tb/tb_eng_model_selftest.sv
