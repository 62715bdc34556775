rtl/acq/spt_acq_seq_queue.sv
rtl/acq/spt_acq_seq_feed.sv
rtl/acq/spt_acq_seq_wipe.sv
rtl/acq/spt_acq_seq.sv
