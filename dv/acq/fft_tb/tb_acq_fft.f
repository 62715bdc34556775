rtl/acq/spt_acq_pkg.sv
rtl/acq/spt_acq_stream_if.sv
rtl/acq/spt_acq_bin_if.sv
rtl/acq/spt_acq_cap_if.sv
rtl/acq/spt_acq_code_if.sv
rtl/acq/spt_acq_irq_if.sv
rtl/acq/spt_acq_job_if.sv
rtl/acq/spt_acq_res_if.sv
rtl/acq/spt_acq_snap_if.sv
rtl/ram/spt_ram_sp.sv
rtl/acq/spt_acq_twiddle_pkg.sv
rtl/acq/spt_acq_delay.sv
rtl/acq/spt_acq_fft_sat_count.sv
rtl/acq/spt_acq_fft_twiddle.sv
rtl/acq/spt_acq_fft_butterfly.sv
rtl/acq/spt_acq_fft_rotate.sv
rtl/acq/spt_acq_fft_multiply.sv
rtl/acq/spt_acq_fft_stage.sv
rtl/acq/spt_acq_fft.sv
rtl/acq/chk/spt_acq_fft_chk.sv
rtl/acq/chk/spt_acq_fft_bind.sv
rtl/ram/models/fakeram7_128x64.sv
rtl/ram/models/fakeram7_2048x39.sv
rtl/ram/models/fakeram7_256x32.sv
rtl/ram/models/fakeram7_256x34.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram_256x64.sv
+incdir+dv/acq/fft_tb
dv/acq/model/spt_acq_fft_model_pkg.sv
dv/acq/fft_tb/tb_acq_fft_pkg.sv
dv/acq/fft_tb/tb_acq_fft.sv
