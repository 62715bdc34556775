-f rtl/spt.f
-f rtl/spt_models.f
-f rtl/spt_chk.f
+incdir+dv/tb
dv/model/spt_eng_model_pkg.sv
dv/model/spt_lp_model_pkg.sv
dv/model/spt_model_pkg.sv
dv/tb/spt_tb_if.sv
dv/tb/spt_tb_pkg.sv
dv/tb/tb_top.sv
