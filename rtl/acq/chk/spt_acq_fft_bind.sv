// FFT checker binding

bind spt_acq_fft spt_acq_fft_chk #(
    .LOG_L_MAX(LOG_L_MAX)
) u_fft_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .log_l    (log_l),
    .in_valid (in.valid),
    .in_first (in.first),
    .in_last  (in.last),
    .out_valid(out.valid),
    .out_first(out.first),
    .out_last (out.last)
);
