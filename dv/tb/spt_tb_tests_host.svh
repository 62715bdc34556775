// Host-side tests

// One channel's code RAM rewritten while the other seven keep running
class spt_test_code_rewrite extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 80 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    spt_chan old_ch, new_ch;
    spt_chan_scn scn;
    longint unsigned from, to;
    logic [31:0] data;
    int unsigned start_block, loads_inside, dumps_inside;
    reset_dut();
    env.timing.keep_events = 1'b1;
    for (int c = 0; c < int'(CHANNELS_PER_ENGINE); c++) begin
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { fast_code == (c == 3 || c[0]); }) $fatal(1, "scenario randomization failed");
      ch = make_channel(c, scn, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, 2);
      chans.push_back(ch);
    end
    old_ch = chans[3];
    setup_meas(2 * BLOCK_SAMPLES + 77, BLOCK_SAMPLES + 33);
    env.start_intake();
    env.wait_blocks(12);

    // STOP channel 3, then wait for the context load that stops it
    env.wait_late_window();
    command(3, OP_STOP);
    env.wait_blocks(2);
    env.rd(chan_addr(3, CH_COMMAND), data);
    check(!data[0], $sformatf("channel 3 still running after STOP: status %08h", data));

    // New signal: 2,044 chips in four epochs of 511, secondary code of 7
    scn = new();
    if (!scn.randomize() with { pilot == 1; }) $fatal(1, "scenario randomization failed");
    new_ch = code_channel(3, scn, 511, 2044, CHIP_RATE_10, 7, 1, gains_wide(), gains_track());
    env.synth.remove(old_ch.sig);

    // Every word of the window, twice, while the engine reads the other channels' codes
    loads_inside = 0;
    dumps_inside = 0;
    for (int pass = 0; pass < 2; pass++) begin
      env.wait_offset(pass == 0 ? 40 : 300);
      from = env.cycle;
      for (int j = 0; j < int'(CODE_WORDS); j++) env.wr(code_addr(3, j), pass == 0 ? 32'($urandom) : new_ch.sig.code_word(j));
      if (env.secondary_enable)
        for (int j = 0; j < int'(SEC_WORDS); j++)
          env.wr(code_addr(3, SEC_BASE_WORD + j), pass == 0 ? 32'($urandom) : new_ch.sig.sec_word(j));
      to = env.cycle;
      foreach (env.timing.loads[k])
        if (env.timing.loads[k].cycle >= from && env.timing.loads[k].cycle <= to) loads_inside++;
      for (int c = 0; c < int'(CHANNELS_PER_ENGINE); c++)
        if (c != 3)
          for (int k = 0; k < env.sb.seen_cycles[c].size(); k++)
            if (env.sb.seen_cycles[c][k] >= from && env.sb.seen_cycles[c][k] <= to) dumps_inside++;
      note($sformatf("code window of channel 3 written (pass %0d) in cycles %0d to %0d", pass, from, to));
    end
    check(loads_inside >= 4, $sformatf("only %0d slot loads of other channels during the rewrites", loads_inside));
    check(dumps_inside >= 1, "no record of the other channels during the rewrites");
    note($sformatf("%0d slot loads and %0d records of the other channels during the rewrites", loads_inside,
                   dumps_inside));

    // COMMIT the new code length and START again
    for (int j = 0; j < 70; j += 9) env.rd(code_addr(3, j), data);
    write_cfg(new_ch);
    command(3, OP_COMMIT);
    env.synth.add(new_ch.sig);
    start_block = int'(env.model.fill_block()) + 2;
    start_channel(new_ch, start_block);
    env.rd(chan_addr(3, CH_COMMAND), data);
    check(data[0], $sformatf("channel 3 not running after START: status %08h", data));
    env.wait_blocks(34);
    env.drain();

    // The other seven ran throughout; channel 3 ran again on its new code
    foreach (chans[k]) begin
      int unsigned c, late;
      c = chans[k].channel;
      late = 0;
      for (int j = 0; j < env.sb.seen_dump_tags[c].size(); j++)
        if (env.sb.seen_dump_tags[c][j][SAMPLE_TAG_W-1:OFFSET_W] >= start_block) late++;
      check(late >= 3, $sformatf("channel %0d: %0d dumps after the restart", c, late));
    end
    check(env.sb.seen_rec[3].size() > 0 && env.sb.seen_rec[3][env.sb.seen_rec[3].size() - 1].session == 8'd3,
          "channel 3: no record of its new session");
  endtask
endclass

// Every interrupt cause: set, enabled, seen on irq, masked and cleared
class spt_test_irq extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 140 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  task expect_irq(bit want, string where);
    env.wait_cycles(4);
    check(env.vif.irq === want, $sformatf("%s: irq %b, want %b", where, env.vif.irq, want));
    env.check_irq(where);
  endtask

  // A pending cause: seen only while enabled, then cleared by its W1C bit
  task cycle_cause(int unsigned cause, string name, int unsigned chan_bits = 0);
    logic [31:0] data;
    env.rd(REG_IRQ_STATUS, data);
    check(data[cause], $sformatf("%s: IRQ_STATUS %02h without the cause", name, data[4:0]));
    env.wr(REG_IRQ_ENABLE, 32'h1F & ~(32'h1 << cause));
    expect_irq(|(data[4:0] & ~(5'h1 << cause)), {name, " pending, every other cause enabled"});
    env.wr(REG_IRQ_ENABLE, 32'h1 << cause);
    expect_irq(1'b1, {name, " enabled"});
    env.wr(REG_IRQ_ENABLE, 32'h0);
    expect_irq(1'b0, {name, " disabled"});
    env.wr(REG_IRQ_ENABLE, 32'h1 << cause);
    expect_irq(1'b1, {name, " enabled again"});
    if (cause == IRQ_CHANNEL) begin
      env.wr(REG_IRQ_STATUS, 32'h1);
      expect_irq(1'b1, "CHANNEL written 1 in IRQ_STATUS (read-only)");
      env.wr(REG_CHAN_EVENT_LO, chan_bits);
    end else begin
      env.wr(REG_IRQ_STATUS, 32'h1 << cause);
    end
    expect_irq(1'b0, {name, " cleared"});
    env.rd(REG_IRQ_STATUS, data);
    check(!data[cause], $sformatf("%s: IRQ_STATUS %02h after the clear", name, data[4:0]));
    env.wr(REG_IRQ_ENABLE, 32'h0);
    note($sformatf("%s: set, enabled, masked and cleared", name));
  endtask

  virtual task run();
    spt_chan chans[$];
    spt_chan idle_ch;
    spt_chan_scn scn;
    longint unsigned block;
    bit clear;
    logic [31:0] data;
    reset_dut();
    env.wr(REG_IRQ_ENABLE, 32'h1F);
    expect_irq(1'b0, "every cause enabled, none pending");
    env.wr(REG_IRQ_ENABLE, 32'h0);

    // REFUSED: START without a commit
    scn = new();
    if (!scn.randomize() with { fast_code == 0; }) $fatal(1, "scenario randomization failed");
    idle_ch = make_channel(7, scn, gains_wide(), gains_track());
    write_cfg(idle_ch);
    start_channel(idle_ch, 2);
    cycle_cause(IRQ_REFUSED, "REFUSED");

    // Seven channels, and channel 6 with a bad-parity code word
    for (int c = 0; c < int'(CHANNELS_PER_ENGINE) - 1; c++) begin
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { fast_code == 0; two_epochs == 0; }) $fatal(1, "scenario randomization failed");
      ch = new(c);
      ch.integ_epochs = 8;
      ch.build(scn, env.synth, env.secondary_enable, gains_wide(), gains_track());
      setup_channel(ch);
      if (c == 6) begin
        env.wr(REG_CONTROL, 32'h2);
        env.wr(code_addr(c, 1), ch.sig.code_word(1));
        env.wr(REG_CONTROL, 32'h0);
      end
      start_channel(ch, 2);
      chans.push_back(ch);
    end
    // Records only once channel 6 has stopped: its code may be read ahead of use
    setup_meas(8 * BLOCK_SAMPLES + 40, BLOCK_SAMPLES);
    env.start_intake();
    env.wait_blocks(4);
    env.wait_late_window();

    // PARITY, then CHANNEL through CHAN_EVENT
    env.rd(chan_addr(6, CH_COMMAND), data);
    check(!data[0] && data[7:4] == CAUSE_PARITY, $sformatf("channel 6 status %08h after a bad code word", data));
    env.rd(REG_CHAN_EVENT_LO, data);
    check(data == 32'h40, $sformatf("CHAN_EVENT_LO %08h after the parity stop of channel 6", data));
    cycle_cause(IRQ_PARITY, "PARITY");
    cycle_cause(IRQ_CHANNEL, "CHANNEL", 32'h40);

    // RECORD_LOSS: the stream held until the record FIFO overflows
    env.sb.allow_loss = 1'b1;
    env.sink.ready_percent = 0;
    note("stream stalled");
    env.wait_blocks(24);
    env.sink.ready_percent = 80;
    env.wait_blocks(3);
    env.wait_late_window();
    check(env.sb.drops > 0, "no record lost while the stream was held");
    env.rd(REG_RECORD_DROPS, data);
    check(data > 0, $sformatf("RECORD_DROPS %0d after the stall", data));
    cycle_cause(IRQ_RECORD_LOSS, "RECORD_LOSS");

    // OVERRUN: a block of samples every 4 cycles, clear of every integration boundary and
    // with no measurement, since records of the overrun block depend on how far the engine got
    env.wr(REG_MEAS_CONTROL, 32'h0);
    block = env.model.fill_block() + 2;
    do begin
      clear = 1'b1;
      block++;
      foreach (chans[k]) begin
        longint e;
        if (k == 6) continue;
        e = chans[k].next_boundary(longint'(block - 2) * BLOCK_SAMPLES);
        if (e < longint'(block + 3) * BLOCK_SAMPLES) clear = 1'b0;
      end
    end while (!clear);
    while (env.model.fill_block() != block + 1) @(posedge env.vif.clk);
    env.sample_period = 4;
    while (env.model.fill_block() != block + 2) @(posedge env.vif.clk);
    env.sample_period = CYCLES_PER_SAMPLE;
    check(env.model.overruns == 1, $sformatf("%0d overruns predicted, want 1", env.model.overruns));
    env.wait_late_window();
    env.rd(REG_CHAN_EVENT_LO, data);
    check(data == 32'h3F, $sformatf("CHAN_EVENT_LO %08h after the overrun, want channels 0 to 5", data));
    cycle_cause(IRQ_OVERRUN, "OVERRUN");
    cycle_cause(IRQ_CHANNEL, "CHANNEL after the overrun", 32'h3F);

    env.drain();
    env.wr(REG_IRQ_ENABLE, 32'h0);
    expect_irq(1'b0, "every cause disabled at the end");
  endtask
endclass

// Random start state, reset alone, a one-cycle reset, and tracking after each
class spt_test_reset_random extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 130 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  task reset_values(string when);
    logic [31:0] data;
    int unsigned regs[12];
    regs = '{REG_VERSION, REG_BUILD, REG_CONTROL, REG_SAMPLE_COUNT_LO, REG_SAMPLE_COUNT_HI, REG_FILL_BLOCK,
             REG_MEAS_PERIOD, REG_MEAS_CONTROL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CHAN_EVENT_LO, REG_REFUSAL};
    foreach (regs[k]) env.rd(20'(regs[k]), data);
    for (int c = 0; c < int'(env.num_engines * CHANNELS_PER_ENGINE); c += 3) begin
      env.rd(chan_addr(c, CH_COMMAND), data);
      check(data == 32'h0, $sformatf("%s: channel %0d STATUS %08h, want 0", when, c, data));
      env.rd(chan_addr(c, CH_LOCK_STATUS), data);
      check(data == 32'h0, $sformatf("%s: channel %0d LOCK_STATUS %08h, want 0", when, c, data));
    end
    check(env.vif.irq === 1'b0 && env.vif.tvalid === 1'b0, $sformatf("%s: irq %b tvalid %b", when, env.vif.irq,
                                                                      env.vif.tvalid));
    note($sformatf("%s: registers at their reset values", when));
  endtask

  // Two channels tracking; records compared with the model
  task traffic(int unsigned blocks);
    spt_chan_scn scn;
    spt_chan ch;
    env.synth.remove_all();
    for (int k = 0; k < 2; k++) begin
      scn = new();
      if (!scn.randomize() with { fast_code == k; }) $fatal(1, "scenario randomization failed");
      ch = make_channel(2 + 5 * k, scn, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, int'(env.model.fill_block()) + 2);
    end
    setup_meas(env.model.sample_count + 2 * BLOCK_SAMPLES + 9, BLOCK_SAMPLES + 100);
    env.start_intake();
    env.wait_blocks(blocks);
  endtask

  virtual task run();
    int unsigned records;
    bit known;

    // Two-state values everywhere in the block before its first clock edge
    known = !$isunknown(env.vif.block_tag) && !$isunknown(env.vif.slot_block) && !$isunknown(env.vif.tdata) &&
            !$isunknown(env.vif.rdata);
    check(known, "the block did not start from a random two-state state (tools/sim word +random_init)");
    note($sformatf("start state: block tag %08h, slot block %08h, rdata %08h, tdata %016h", env.vif.block_tag,
                   env.vif.slot_block[0], env.vif.rdata, env.vif.tdata));

    // Reset out of the random state, then tracking
    reset_dut();
    reset_values("after reset from a random state");
    traffic(30);
    env.drain();
    records = env.sb.n_records;
    check(records >= 20, $sformatf("%0d records after the first reset", records));

    // Reset alone: nothing in flight
    env.wait_cycles(100);
    reset_dut();
    reset_values("after a reset with no traffic");
    env.wait_cycles(3000);
    reset_values("3,000 cycles later");

    // Reset for one cycle, with samples and records in flight
    traffic(12);
    note("one-cycle reset");
    env.vif.rst_n <= 1'b0;
    @(posedge env.vif.clk);
    env.vif.rst_n <= 1'b1;
    env.sample_on = 1'b0;
    env.wait_cycles(2);
    check(env.resets == 3, $sformatf("%0d resets seen, want 3", env.resets));
    reset_values("after a one-cycle reset");
    records = env.sb.n_records;
    traffic(30);
    env.drain();
    check(env.sb.n_records - records >= 20, $sformatf("%0d records after the one-cycle reset",
                                                      env.sb.n_records - records));
  endtask
endclass

// Channel monitor window: access, SLVERR, busy, parity and the sine-BOC sweep rule
class spt_test_mon_regs extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 130 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  task expect_commit(spt_chan ch, bit accept, string what);
    logic [31:0] prior, later;
    env.rd(chan_addr(ch.channel, CH_COMMAND), prior);
    command(ch.channel, OP_COMMIT);
    env.rd(chan_addr(ch.channel, CH_COMMAND), later);
    if (accept) begin
      check(later[11:8] == prior[11:8] + 4'd1, $sformatf("%s: refused (status %08h)", what, later));
    end else begin
      check(later[11:8] == prior[11:8] && later[7:4] == CAUSE_CONFIG,
            $sformatf("%s: not refused with CONFIG (status %08h)", what, later));
      env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
    end
  endtask

  // Sine-BOC words: M, spacing, kappa and the sweep in REC0
  task boc_case(spt_chan ch, int unsigned m, logic [31:0] spacing, int unsigned pull, int unsigned step,
                int unsigned count, bit accept);
    env.wr(chan_addr(ch.channel, CH_MODE), {24'd0, 4'(m), 3'd0, 1'b1});
    env.wr(chan_addr(ch.channel, CH_SPACING), spacing);
    env.wr(chan_addr(ch.channel, CH_KAPPA), {8'd0, 8'd4, 8'(pull), 8'(pull)});
    env.wr(mon_addr(ch.channel, MON_REC0), {4'd3, 4'd2, 8'(count), 16'(step)});
    expect_commit(ch, accept, $sformatf("sine-BOC M %0d kappa %0d STEP %0d COUNT %0d", m, pull, step, count));
  endtask

  // Sine-BOC SETTLE against 2^AVG_SHIFT, with the other fields of MON0 and MON1 kept
  task settle_case(spt_chan ch, int unsigned shift, int unsigned settle);
    logic [31:0] mon0, mon1;
    mon0 = ch.cfg[CH_MON0 / 4];
    mon1 = ch.cfg[CH_MON1 / 4];
    mon0[11:8] = 4'(shift);
    mon1[31:24] = 8'(settle);
    env.wr(chan_addr(ch.channel, CH_MON0), mon0);
    env.wr(chan_addr(ch.channel, CH_MON1), mon1);
    expect_commit(ch, settle >= (1 << shift), $sformatf("sine-BOC AVG_SHIFT %0d SETTLE %0d", shift, settle));
  endtask

  virtual task run();
    logic [31:0] data;
    logic [1:0] resp;
    spt_chan ch, boc;
    spt_chan_scn scn;
    int unsigned built;
    longint step_at;
    reset_dut();
    built = env.num_engines * CHANNELS_PER_ENGINE;

    // Undefined words after reset; every other offset and the ends of the window
    note("window after reset");
    for (int c = 0; c < int'(built); c += 5) begin
      for (int off = 0; off < int'(MON_STRIDE); off += 4) env.rd(mon_addr(c, off), data);
      for (int off = 4 * MON_WORDS; off < int'(MON_STRIDE); off += 4) env.wr(mon_addr(c, off), 32'hFFFF_FFFF);
    end
    env.rd(20'(MON_BASE - 4), data);
    env.rd(20'(MON_BASE + NUM_CHANNELS * MON_STRIDE), data);
    env.wr(20'(MON_BASE + NUM_CHANNELS * MON_STRIDE), 32'h1);

    // Read and write, with strobes and both orders of AW and W
    note("read and write");
    for (int pass = 0; pass < 3; pass++) begin
      env.axil.order = pass == 0 ? AXIL_ANY_ORDER : (pass == 1 ? AXIL_AW_FIRST : AXIL_W_FIRST);
      for (int c = pass; c < int'(built); c += 3)
        for (int w = 0; w < int'(MON_WORDS); w++) env.wr(mon_addr(c, 4 * w), $urandom);
      for (int c = pass; c < int'(built); c += 3)
        for (int w = 0; w < int'(MON_WORDS); w++) env.wr(mon_addr(c, 4 * w), $urandom, 4'($urandom_range(1, 14)));
      for (int c = pass; c < int'(built); c += 3)
        for (int off = 0; off < int'(MON_STRIDE); off += 4) env.rd(mon_addr(c, off), data);
    end
    env.axil.order = AXIL_ANY_ORDER;
    for (int k = 0; k < 4; k++) begin
      env.axil.max_delay = 0;
      fork
        env.wr(mon_addr(k, MON_REC1), $urandom);
        env.rd(mon_addr(k, MON_REC1), data);
      join
      env.axil.max_delay = 3;
    end

    // Sweep rule of a sine-BOC channel, on both sides of each limit
    note("sine-BOC sweep rule");
    scn = new();
    if (!scn.randomize() with { fast_code == 0; two_epochs == 0; sec_len == 0; }) $fatal(1, "scenario randomization failed");
    boc = make_channel(1, scn, gains_wide(), gains_track());
    write_cfg(boc);
    boc_case(boc, 2, 32'h1000_0000, 0, 16384, 14, 1'b0);
    boc_case(boc, 2, 32'h1000_0000, 0, 16383, 13, 1'b0);
    boc_case(boc, 2, 32'h1000_0000, 0, 16383, 14, 1'b1);
    boc_case(boc, 2, 32'h1000_0000, 128, 10923, 40, 1'b0);
    boc_case(boc, 2, 32'h1000_0000, 128, 10922, 19, 1'b0);
    boc_case(boc, 2, 32'h1000_0000, 128, 10922, 20, 1'b1);
    boc_case(boc, 12, 32'h0200_0000, 200, 981, 255, 1'b0);
    boc_case(boc, 12, 32'h0200_0000, 200, 980, 201, 1'b0);
    boc_case(boc, 12, 32'h0200_0000, 200, 980, 202, 1'b1);
    boc_case(boc, 6, 32'h1000_0000, 0, 5461, 0, 1'b0);
    boc_case(boc, 6, 32'h1000_0000, 0, 5461, 38, 1'b1);

    // Settling rule of a sine-BOC channel, on both sides of 2^AVG_SHIFT
    note("sine-BOC settle rule");
    settle_case(boc, 0, 0);
    settle_case(boc, 0, 1);
    settle_case(boc, 2, 3);
    settle_case(boc, 2, 4);
    settle_case(boc, 5, 31);
    settle_case(boc, 5, 32);
    settle_case(boc, 7, 127);
    settle_case(boc, 7, 255);
    settle_case(boc, 8, 255);
    settle_case(boc, 15, 255);
    env.wr(chan_addr(boc.channel, CH_MON0), boc.cfg[CH_MON0 / 4]);
    env.wr(chan_addr(boc.channel, CH_MON1), boc.cfg[CH_MON1 / 4]);
    expect_commit(boc, 1'b1, "sine-BOC with MON0 and MON1 restored");

    // The rule is for sine-BOC only
    env.wr(chan_addr(boc.channel, CH_MODE), boc.cfg[CH_MODE / 4]);
    env.wr(chan_addr(boc.channel, CH_SPACING), boc.cfg[CH_SPACING / 4]);
    env.wr(mon_addr(boc.channel, MON_REC0), {4'd3, 4'd2, 8'd0, 16'hFFFF});
    expect_commit(boc, 1'b1, "BPSK-R with a sweep that breaks the sine-BOC rule");

    // Parity: a monitor word with bad parity refuses the COMMIT
    note("parity");
    env.wr(REG_CONTROL, 32'h2);
    env.wr(mon_addr(boc.channel, MON_REC1), boc.cfg[W_REC1]);
    env.wr(REG_CONTROL, 32'h0);
    env.rd(mon_addr(boc.channel, MON_REC1), data);
    command(boc.channel, OP_COMMIT);
    env.rd(chan_addr(boc.channel, CH_COMMAND), data);
    check(data[7:4] == CAUSE_PARITY, $sformatf("COMMIT with REC1 of bad parity: status %08h", data));
    env.wr(mon_addr(boc.channel, MON_REC1), boc.cfg[W_REC1]);
    env.wr(REG_IRQ_STATUS, 32'h1F);

    // A running channel: monitor words refused while its commit is busy
    note("running channel");
    scn = new();
    if (!scn.randomize() with { fast_code == 0; }) $fatal(1, "scenario randomization failed");
    ch = make_channel(4, scn, gains_wide(), gains_track());
    setup_channel(ch);
    start_channel(ch, 2);
    setup_meas(2 * BLOCK_SAMPLES + 60, BLOCK_SAMPLES + 211);
    env.start_intake();
    env.wait_blocks(16);
    env.wait_late_window();
    // SLIP_THR of 1/256 cycle, so that cycle slips show in the records
    ch.cfg[W_MON2][31:24] = 8'd1;
    env.wr(mon_addr(ch.channel, MON_MON2), ch.cfg[W_MON2]);
    command(ch.channel, OP_COMMIT);
    env.wr_resp(mon_addr(ch.channel, MON_REC0), 32'h1234_5678, 4'hF, resp);
    check(resp == RESP_SLVERR, "REC0 write while the commit is busy not refused");
    env.wr_resp(mon_addr(ch.channel, MON_REC1), 32'h1234_5678, 4'b0011, resp);
    check(resp == RESP_SLVERR, "REC1 write while the commit is busy not refused");
    env.rd(mon_addr(ch.channel, MON_REC0), data);
    check(data == ch.cfg[W_REC0], $sformatf("REC0 %08h after a refused write, want %08h", data, ch.cfg[W_REC0]));
    env.wr_resp(mon_addr(ch.channel, 16), 32'h1, 4'hF, resp);
    check(resp == RESP_SLVERR, "write to monitor offset 0x10 not refused");
    for (int k = 0; k < 12; k++) begin
      env.wait_late_window();
      env.rd(chan_addr(ch.channel, CH_COMMAND), data);
    end
    check(!data[1], "COMMIT_BUSY still set 12 blocks after the commit");
    env.wr_resp(mon_addr(ch.channel, MON_REC0), ch.cfg[W_REC0], 4'hF, resp);
    check(resp == RESP_OKAY, "REC0 write refused after the commit completed");

    // Wait for carrier lock, which a slip needs before the dump that sees it
    data = '0;
    for (int k = 0; k < 40 && !data[1]; k++) begin
      env.wait_late_window();
      env.rd(chan_addr(ch.channel, CH_LOCK_STATUS), data);
    end
    check(data[1], $sformatf("channel %0d: no carrier lock within 40 blocks (LOCK_STATUS %08h)", ch.channel, data));

    // Step the carrier phase by 0.1 cycle three blocks ahead. The loop takes back
    // at most about 0.015 cycle of it before the second dump after the step, so that
    // dump sees a phase error far above SLIP_THR whatever the noise.
    step_at = longint'(env.model.sample_count / BLOCK_SAMPLES + 3) * BLOCK_SAMPLES + 200;
    ch.sig.carrier_step_at = real'(step_at);
    ch.sig.carrier_step = 0.1;
    note($sformatf("channel %0d: carrier phase step of %0.2f cycle at sample %0d", ch.channel, ch.sig.carrier_step,
                   step_at));
    env.wait_blocks(16);
    env.drain();
    check(env.sb.seen_rec[ch.channel].size() >= 15, $sformatf("%0d records", env.sb.seen_rec[ch.channel].size()));

    // The copied SLIP_THR shows in the records of the new generation
    begin
      int unsigned slips, newer;
      slips = 0;
      newer = 0;
      for (int j = 0; j < env.sb.seen_rec[ch.channel].size(); j++) begin
        if (env.sb.seen_rec[ch.channel][j].gen != env.sb.seen_rec[ch.channel][0].gen) begin
          newer++;
          if (env.sb.seen_rec[ch.channel][j].flags[FLAG_CYCLE_SLIP]) slips++;
        end
      end
      note($sformatf("channel %0d: %0d of %0d records under SLIP_THR 1 flag a cycle slip", ch.channel, slips, newer));
      check(newer >= 5 && slips >= 1, "no cycle slip flagged under SLIP_THR 1");
    end

    // The records that cover the first two dumps after the step flag the slip
    begin
      longint after[$];
      int covering[$];
      bit locked, flagged;
      for (int j = 0; j < env.sb.seen_recs[ch.channel].size(); j++) begin
        dump_rec_t d;
        d = env.sb.seen_recs[ch.channel][j];
        if (d.kind == REC_DUMP && sample_of(d.sample) > step_at && after.size() < 2)
          after.push_back(sample_of(d.sample));
      end
      check(after.size() == 2, $sformatf("channel %0d: %0d dumps after the phase step", ch.channel, after.size()));
      locked = 1'b0;
      flagged = 1'b0;
      foreach (after[d]) begin
        for (int j = 0; j < env.sb.seen_rec[ch.channel].size(); j++) begin
          if (sample_of(env.sb.seen_rec[ch.channel][j].sample) > after[d]) begin
            covering.push_back(j);
            flagged |= env.sb.seen_rec[ch.channel][j].flags[FLAG_CYCLE_SLIP];
            break;
          end
        end
      end
      for (int j = 0; j < env.sb.seen_rec[ch.channel].size(); j++)
        if (sample_of(env.sb.seen_rec[ch.channel][j].sample) <= step_at)
          locked = env.sb.seen_rec[ch.channel][j].flags[FLAG_CARRIER_LOCK];
      note($sformatf("channel %0d: dumps after the step at %0d, covered by records %p (indexes), slip flagged %b, carrier lock before the step %b",
                     ch.channel, after.size() > 0 ? after[0] : 0, covering, flagged, locked));
      check(covering.size() == 2, $sformatf("channel %0d: no record after the dumps past the step", ch.channel));
      check(locked, $sformatf("channel %0d: no carrier lock before the phase step", ch.channel));
      check(flagged, $sformatf("channel %0d: phase step of 0.1 cycle at sample %0d not flagged as a cycle slip",
                               ch.channel, step_at));
    end
  endtask
endclass

// Hand-off between a test and the C program that the top runs
class spt_c_port;
  static bit          attached;
  static bit          request;
  static bit          done;
  static int          errors;
  static int          values[string];
  static logic [31:0] code[$];
  static logic [31:0] sec[$];
endclass

// One channel programmed by C through the register header
class spt_test_c_header extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 140 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan_scn scn;
    spt_chan ch;
    real expected_cn0;
    reset_dut();
    scn = new();
    if (!scn.randomize() with { fast_code == 0; pilot == 1; }) $fatal(1, "scenario randomization failed");
    ch = make_channel(9 % (env.num_engines * CHANNELS_PER_ENGINE), scn, gains_wide(), gains_track());
    note(scn_str(ch));
    ch.handover(2);

    // Values the C program packs into fields
    spt_c_port::values["channel"] = ch.channel;
    spt_c_port::values["num_engines"] = env.num_engines;
    spt_c_port::values["vevl_enable"] = env.vevl_enable;
    spt_c_port::values["secondary_enable"] = env.secondary_enable;
    spt_c_port::values["pilot"] = ch.cfg[CH_MODE / 4][1];
    spt_c_port::values["code_len"] = ch.code_len;
    spt_c_port::values["epoch_len"] = ch.epoch_len;
    spt_c_port::values["integ_epochs"] = ch.integ_epochs;
    spt_c_port::values["epochs_per_code"] = ch.code_len / ch.epoch_len;
    spt_c_port::values["sec_len"] = ch.sig.sec_len;
    spt_c_port::values["spacing"] = ch.cfg[CH_SPACING / 4];
    spt_c_port::values["code_nominal"] = ch.cfg[CH_CODE_NOMINAL / 4];
    spt_c_port::values["aid_scale"] = ch.cfg[CH_AID / 4][23:0];
    spt_c_port::values["sig_thr"] = ch.cfg[CH_MON0 / 4][7:0];
    spt_c_port::values["avg_shift"] = ch.cfg[CH_MON0 / 4][11:8];
    spt_c_port::values["lock_on"] = ch.cfg[CH_MON0 / 4][23:16];
    spt_c_port::values["lock_off"] = ch.cfg[CH_MON0 / 4][31:24];
    spt_c_port::values["pli_thr"] = ch.cfg[CH_MON1 / 4][15:0];
    spt_c_port::values["nbw"] = ch.nbw;
    spt_c_port::values["cn0_offset"] = ch.cn0_offset;
    for (int k = 0; k < int'(NUM_COEF); k++) begin
      spt_c_port::values[$sformatf("track_mant_%0d", k)] = ch.cfg[CH_COEF_TRACK / 4 + k][15:0];
      spt_c_port::values[$sformatf("track_shift_%0d", k)] = ch.cfg[CH_COEF_TRACK / 4 + k][20:16];
      spt_c_port::values[$sformatf("wide_mant_%0d", k)] = ch.cfg[CH_COEF_WIDE / 4 + k][15:0];
      spt_c_port::values[$sformatf("wide_shift_%0d", k)] = ch.cfg[CH_COEF_WIDE / 4 + k][20:16];
    end
    spt_c_port::values["ho_start"] = ch.ho[0];
    spt_c_port::values["ho_chip"] = ch.ho[1][13:0];
    spt_c_port::values["ho_echip"] = ch.ho[1][29:16];
    spt_c_port::values["ho_frac"] = ch.ho[2];
    spt_c_port::values["ho_code_rate"] = ch.ho[3];
    spt_c_port::values["ho_phase"] = ch.ho[4];
    spt_c_port::values["ho_carrier_rate"] = ch.ho[5];
    spt_c_port::values["ho_ecount"] = ch.ho[6][7:0];
    spt_c_port::values["ho_sec"] = ch.ho[6][26:16];
    spt_c_port::values["run_blocks"] = 110;
    spt_c_port::values["meas_first"] = 2 * BLOCK_SAMPLES + 100;
    spt_c_port::values["meas_period"] = 3 * BLOCK_SAMPLES;
    // C/N0 window around the testbench's own prediction. The margin covers the
    // estimate's log table (up to 0.26 dB a term, four terms) and tracking losses.
    expected_cn0 = ch.expected_cn0_db();
    spt_c_port::values["cn0_min"] = int'($floor(expected_cn0 - 2.0));
    spt_c_port::values["cn0_max"] = int'($ceil(expected_cn0 + 1.0));
    note($sformatf("channel %0d: %0.2f dB-Hz synthesized, %0.2f dB-Hz expected at the monitor, NBW %0d",
                   ch.channel, real'(scn.cn0_cdb) / 100.0, expected_cn0, ch.nbw));
    for (int j = 0; j < (ch.code_len + 31) / 32; j++) spt_c_port::code.push_back(ch.sig.code_word(j));
    for (int j = 0; j < (ch.sig.sec_len + 31) / 32; j++) spt_c_port::sec.push_back(ch.sig.sec_word(j));
    env.synth.add(ch.sig);

    // The C program runs in the top and reports its error count
    check(spt_c_port::attached, "no C program in this build (file list dv/tb/tb_top_c.f)");
    if (!spt_c_port::attached) return;

    // Follow the program's START and STOP, which fall anywhere in a block
    env.sb.start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        env.sb.watch_sessions();
      end
    join_none
    spt_c_port::request = 1'b1;
    while (!spt_c_port::done) @(posedge env.vif.clk);
    check(spt_c_port::errors == 0, $sformatf("C program: %0d errors", spt_c_port::errors));
    env.drain();
    check(env.sb.seen_rec[ch.channel].size() >= 10, $sformatf("channel %0d: %0d records", ch.channel,
                                                              env.sb.seen_rec[ch.channel].size()));
  endtask
endclass
