// Lock monitor checker binding

bind spt_mon spt_mon_chk u_mon_chk (
    .clk(clk),
    .rst_n(rst_n),
    .decide_valid(valid_q[12]),
    .boc(boc_q[13]),
    .presence_lock(locks_q[13].code_lock),
    .reported(reported_13),
    .energy_clean(energy_clean_13),
    .side_clean(side_clean_13),
    .floor_ok(floor_ok_13),
    .settling(settling_13),
    .energy_trip(energy_trip_13),
    .side_trip(side_trip_13),
    .recovering(rec_recovering_13),
    .carrier_lock(carrier_lock_next),
    .carrier_armed(carrier_armed_next),
    .slip_valid(valid_q[5]),
    .slip_dump(slip_dump_q[6]),
    .carrier_armed_before(carrier_armed_q[6]),
    .answer_valid(dump_answer),
    .answer_boc(boc_answer_15),
    .answer_code_lock(reported_15),
    .answer_side_peak(mon.rsp_side_peak)
);
