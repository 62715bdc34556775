// Replica unit checker binding

bind spt_rep spt_rep_chk #(
    .LOOKAHEAD  (LOOKAHEAD),
    .LOOKAHEAD_W(LOOKAHEAD_W)
) u_rep_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (slot.load),
    .kill         (slot.kill),
    .primed       (slot.primed),
    .done         (slot.done),
    .smp_valid    (slot.smp_valid),
    .smp_ready    (slot.smp_ready),
    .smp_offset   (slot.smp_offset),
    .code_rd      (slot.code_rd),
    .code_rd_valid(slot.code_rd_valid),
    .idle         (state_q == ST_IDLE),
    .running      (state_q == ST_RUN),
    .la_count     (la_count_q),
    .switch_now   (switch_now),
    .code_len_old (cfg_old_q.code_len),
    .code_len_new (pend_cfg_q.code_len),
    .sec_len_old  (cfg_old_q.sec_len),
    .sec_len_new  (pend_cfg_q.sec_len)
);
