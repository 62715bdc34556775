// Checker bindings of the host side

bind spt_top spt_top_chk u_top_chk (.*);

bind spt_smp spt_smp_chk #(
    .COUNT_W(spt_pkg::SAMPLE_COUNT_W)
) u_smp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .accept    (accept),
    .count_q   (count_q),
    .low_full_q(low_full_q)
);

bind spt_meas spt_meas_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .OUTQ_DEPTH(OUTQ_DEPTH),
    .REC_BEATS (spt_pkg::REC_BEATS)
) u_meas_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rec_valid      (rec.valid),
    .rec_loss_flag  (rec.rec.flags[spt_pkg::FLAG_RECORD_LOSS]),
    .take           (take),
    .drop           (drop),
    .publish        (publish),
    .stage_valid_q  (stage_valid_q),
    .stage_free     (stage_free),
    .stage_beat_q   (stage_beat_q),
    .stage_loss_flag(stage_rec_q.flags[spt_pkg::FLAG_RECORD_LOSS]),
    .loss_pending_q (loss_pending_q),
    .wr_ptr_q       (wr_ptr_q),
    .rd_ptr_q       (rd_ptr_q),
    .reserved_q     (reserved_q),
    .filled_q       (filled_q),
    .rd_go          (rd_go),
    .rd_inflight_q  (rd_inflight_q),
    .outq_level_q   (outq_level_q),
    .ram_we         (ram_we)
);
