rtl/acq/spt_acq_mul.sv
