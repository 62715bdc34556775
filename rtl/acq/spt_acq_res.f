rtl/acq/spt_acq_res.sv
