// Record release checker binding

bind spt_lp_hold spt_lp_hold_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .DEPTH       (DEPTH)
) u_hold_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .level(level_q),
    .deferred(defer_q != DEFER_NONE),
    .marker_valid(marker_valid),
    .dump_valid(dump_valid),
    .marker_kept(marker_keep),
    .marker_index(marker_index),
    .marker_sample(marker_rec.sample),
    .push_index(ADDR_W'(push_rec.channel)),
    .push_sample(push_rec.sample),
    .held(held_q),
    .pending(pending_q)
);
