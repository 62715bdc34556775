dv/acq/model/spt_acq_fft_model_pkg.sv
dv/acq/fft_tb/tb_acq_fft_model.sv
