// Results unit checker binding

bind spt_acq_res spt_acq_res_chk u_res_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (seq.job_start),
    .job_end       (seq.job_end),
    .bin_valid     (bin_in.valid),
    .credit_take   (seq.credit_take),
    .credit_release(seq.credit_release),
    .credit_avail  (seq.credit_avail),
    .summary_done  (seq.summary_done),
    .summary_due   (summary_due_q),
    .start_summary (start_summary),
    .staged        (staged_q),
    .writing       (writing_q),
    .writing_bin   (writing_bin_q),
    .reserved      (reserved_q),
    .held_bins     (held_bins_q),
    .filled        (filled_q),
    .rd_inflight   (rd_inflight_q),
    .outq_level    (outq_level_q),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast)
);
