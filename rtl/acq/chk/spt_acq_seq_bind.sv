// Sequencer checker binding

bind spt_acq_seq spt_acq_seq_chk u_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fwd_valid     (fwd.valid),
    .fwd_first     (fwd.first),
    .fwd_last      (fwd.last),
    .fwd_meta      (fwd.meta),
    .queued        (job.queued),
    .running       (job.running),
    .current       (job.current),
    .push          (job.push),
    .credit_take   (res.credit_take),
    .credit_release(res.credit_release),
    .credit_avail  (res.credit_avail),
    .snap_rd_en    (snap.rd_en),
    .snap_rd_addr  (snap.rd_addr),
    .snap_valid    (cap.snap_valid),
    .snap_len      (cap.snap_len),
    .job_start     (res.job_start),
    .job_end       (res.job_end),
    .summary_done  (res.summary_done),
    .frame_start   (frame_start),
    .frame_done    (acc.frame_done),
    .pending       (pending_q)
);
