// Correlator checker binding

bind spt_cor spt_cor_chk u_cor_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (corr.start),
    .flush      (corr.flush),
    .beat_valid (corr.beat_valid),
    .beat_marker(corr.beat_marker),
    .beat_last  (corr.beat_last),
    .record_due (record_due),
    .fifo_room  (fifo_room),
    .dump_valid (dump.valid),
    .dump_ready (dump.ready),
    .dump_rec   (dump.rec),
    .drained    (corr.drained)
);
