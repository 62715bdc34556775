rtl/acq/chk/spt_acq_fft_chk.sv
rtl/acq/chk/spt_acq_fft_bind.sv
rtl/acq/chk/spt_acq_in_chk.sv
rtl/acq/chk/spt_acq_in_bind.sv
rtl/acq/chk/spt_acq_code_chk.sv
rtl/acq/chk/spt_acq_code_bind.sv
rtl/acq/chk/spt_acq_seq_chk.sv
rtl/acq/chk/spt_acq_seq_bind.sv
rtl/acq/chk/spt_acq_mul_chk.sv
rtl/acq/chk/spt_acq_mul_bind.sv
rtl/acq/chk/spt_acq_acc_chk.sv
rtl/acq/chk/spt_acq_acc_bind.sv
rtl/acq/chk/spt_acq_res_chk.sv
rtl/acq/chk/spt_acq_res_bind.sv
rtl/acq/chk/spt_acq_reg_chk.sv
rtl/acq/chk/spt_acq_reg_bind.sv
rtl/acq/chk/spt_acq_top_chk.sv
rtl/acq/chk/spt_acq_top_bind.sv
