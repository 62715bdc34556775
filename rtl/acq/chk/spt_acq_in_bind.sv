// Intake checker binding

bind spt_acq_in spt_acq_in_chk #(
    .SNAP_SAMPLES(SNAP_SAMPLES)
) u_in_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (cap.start),
    .busy        (cap.busy),
    .snap_valid  (cap.snap_valid),
    .done        (cap.done),
    .accept      (accept),
    .sample_count(cap.sample_count),
    .rd_en       (snap.rd_en),
    .rd_addr     (snap.rd_addr),
    .rd_valid    (snap.rd_valid),
    .host_req    (cap.host_req),
    .host_addr   (cap.host_addr),
    .host_ack    (cap.host_ack),
    .host_valid  (cap.host_valid),
    .ram_we      (u_ram.wr_go),
    .wr_valid    (u_ram.wr_valid),
    .wr_pending  (u_ram.wr_pending_q),
    .wr_go       (u_ram.wr_go)
);
