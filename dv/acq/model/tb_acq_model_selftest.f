rtl/acq/spt_acq_pkg.sv
dv/acq/model/spt_acq_fft_model_pkg.sv
dv/acq/model/spt_acq_model_pkg.sv
dv/acq/model/spt_acq_model_selftest.sv
