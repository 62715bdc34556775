// Multiplier checker binding

bind spt_acq_mul spt_acq_mul_chk u_mul_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (job.running),
    .in_valid      (in.valid),
    .in_first      (in.first),
    .in_last       (in.last),
    .in_meta       (in.meta),
    .out_valid     (out.valid),
    .out_first     (out.first),
    .out_last      (out.last),
    .out_meta      (out.meta),
    .code_sat_valid(res.code_sat_valid)
);
