rtl/acq/spt_acq_code.sv
