rtl/acq/spt_acq_pkg.sv
rtl/acq/spt_acq_cap_if.sv
rtl/acq/spt_acq_job_if.sv
rtl/acq/spt_acq_code_if.sv
rtl/acq/spt_acq_snap_if.sv
rtl/acq/spt_acq_stream_if.sv
rtl/acq/spt_acq_bin_if.sv
rtl/acq/spt_acq_res_if.sv
rtl/acq/spt_acq_irq_if.sv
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
rtl/acq/spt_acq_in_ram.sv
rtl/acq/spt_acq_in_pwr.sv
rtl/acq/spt_acq_in.sv
rtl/acq/spt_acq_code.sv
rtl/acq/spt_acq_seq_queue.sv
rtl/acq/spt_acq_seq_feed.sv
rtl/acq/spt_acq_seq_wipe.sv
rtl/acq/spt_acq_seq.sv
rtl/acq/spt_acq_mul.sv
rtl/acq/spt_acq_acc_cells.sv
rtl/acq/spt_acq_acc_peak.sv
rtl/acq/spt_acq_acc.sv
rtl/acq/spt_acq_res.sv
rtl/acq/spt_acq_reg_axil.sv
rtl/acq/spt_acq_reg_check.sv
rtl/acq/spt_acq_reg_cmd.sv
rtl/acq/spt_acq_reg_job.sv
rtl/acq/spt_acq_reg.sv
rtl/acq/spt_acq_top.sv
