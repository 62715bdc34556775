-f rtl/spt_acq.f
-f rtl/spt_models.f
-f rtl/spt_acq_chk.f
dv/acq/model/spt_acq_fft_model_pkg.sv
dv/acq/model/spt_acq_model_pkg.sv
+incdir+dv/acq/tb
dv/acq/tb/spt_acq_tb_if.sv
dv/acq/tb/spt_acq_tb_pkg.sv
dv/acq/tb/tb_acq_top.sv
