// Code bank checker binding

bind spt_acq_code spt_acq_code_chk u_code_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_bank        (job.current.bank),
    .job_log_n       (job.current.log_n),
    .job_padded      (job.current.padded),
    .replica_start   (code.replica_start),
    .replica_busy    (code.replica_busy),
    .replica_valid   (code.replica_valid),
    .replica_zero    (code.replica_zero),
    .replica_negative(code.replica_negative),
    .replica_last    (code.replica_last),
    .parity_error    (code.parity_error),
    .host_req        (code.host_req),
    .host_we         (code.host_we),
    .host_bank       (code.host_bank),
    .host_addr       (code.host_addr),
    .host_ack        (code.host_ack),
    .host_rvalid     (code.host_rvalid)
);
