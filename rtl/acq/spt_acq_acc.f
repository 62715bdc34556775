rtl/acq/spt_acq_acc_cells.sv
rtl/acq/spt_acq_acc_peak.sv
rtl/acq/spt_acq_acc.sv
