rtl/acq/spt_acq_reg_axil.sv
rtl/acq/spt_acq_reg_check.sv
rtl/acq/spt_acq_reg_cmd.sv
rtl/acq/spt_acq_reg_job.sv
rtl/acq/spt_acq_reg.sv
