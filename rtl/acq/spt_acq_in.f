rtl/acq/spt_acq_in_ram.sv
rtl/acq/spt_acq_in_pwr.sv
rtl/acq/spt_acq_in.sv
