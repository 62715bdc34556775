// Control, register and full-size tests

// Reset in mid-traffic, then the first cycle after release
class spt_test_reset extends spt_test;
  bit stop_background;

  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 120 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  task traffic(int unsigned blocks);
    spt_chan_scn scn;
    spt_chan ch;
    for (int k = 0; k < 2; k++) begin
      scn = new();
      if (!scn.randomize() with { fast_code == k; }) $fatal(1, "scenario randomization failed");
      ch = make_channel(3 * k, scn, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, int'(env.model.fill_block()) + 2);
    end
    setup_meas(env.model.sample_count + 2 * BLOCK_SAMPLES, BLOCK_SAMPLES);
    env.start_intake();
    env.wait_blocks(blocks);
  endtask

  task background_reads();
    while (!stop_background) begin
      logic [31:0] data;
      logic [19:0] addr;
      case ($urandom_range(0, 3))
        0: addr = REG_VERSION;
        1: addr = REG_IRQ_ENABLE;
        2: addr = chan_addr(3, CH_COMMAND);
        default: addr = REG_MEAS_PERIOD;
      endcase
      env.rd(addr, data);
    end
  endtask

  virtual task run();
    int unsigned waited;
    bit accepted_ar, accepted_aw, accepted_w;
    logic [31:0] data;
    reset_dut();
    env.sink.ready_percent = 25;
    traffic(12);

    // Reset with reads, a half-done write and stream beats in flight
    stop_background = 1'b0;
    fork
      background_reads();
    join_none
    env.axil.order = AXIL_AW_FIRST;
    env.axil.max_delay = 6;
    fork
      begin
        logic [1:0] resp;
        env.wr_resp(REG_IRQ_ENABLE, 32'h1F, 4'hF, resp);
      end
    join_none
    waited = 0;
    while (!(env.vif.tvalid && (env.vif.arvalid || env.vif.rvalid) && (env.vif.awvalid || env.vif.wvalid)) &&
           waited < 200000) begin
      @(posedge env.vif.clk);
      waited++;
      if (!(env.vif.awvalid || env.vif.wvalid || env.vif.bvalid || env.vif.bready) && waited % 16 == 0)
        fork
          begin
            logic [1:0] resp;
            env.wr_resp(REG_IRQ_ENABLE, 32'h1F, 4'hF, resp);
          end
        join_none
    end
    check(env.vif.tvalid, "no stream beat in flight at reset");
    note($sformatf("reset with tvalid %b arvalid %b rvalid %b awvalid %b wvalid %b", env.vif.tvalid,
                   env.vif.arvalid, env.vif.rvalid, env.vif.awvalid, env.vif.wvalid));
    env.vif.rst_n <= 1'b0;
    stop_background = 1'b1;
    @(posedge env.vif.clk);
    wait fork;
    env.axil.order = AXIL_ANY_ORDER;
    env.axil.max_delay = 3;

    // Requests on every port during reset; none may be accepted
    env.vif.awvalid <= 1'b1;
    env.vif.awaddr <= REG_IRQ_ENABLE;
    env.vif.wvalid <= 1'b1;
    env.vif.wdata <= 32'h0000_0010;
    env.vif.wstrb <= 4'hF;
    env.vif.arvalid <= 1'b1;
    env.vif.araddr <= REG_VERSION;
    env.vif.bready <= 1'b1;
    env.vif.rready <= 1'b1;
    env.sink.ready_percent = 100;
    env.wait_cycles(20);

    // Release with the requests held: they are taken in the first cycle
    env.vif.rst_n <= 1'b1;
    env.sample_on = 1'b0;
    @(posedge env.vif.clk);
    accepted_ar = env.vif.arready;
    accepted_aw = env.vif.awready;
    accepted_w = env.vif.wready;
    check(accepted_ar, "arready low in the first cycle after reset");
    check(accepted_aw, "awready low in the first cycle after reset");
    check(accepted_w, "wready low in the first cycle after reset");
    if (accepted_ar) env.vif.arvalid <= 1'b0;
    if (accepted_aw) env.vif.awvalid <= 1'b0;
    if (accepted_w) env.vif.wvalid <= 1'b0;
    waited = 0;
    while ((env.vif.arvalid || env.vif.awvalid || env.vif.wvalid || env.r_exp_q.size() > 0 ||
            env.b_resp_q.size() > 0 || env.aw_addr_q.size() > 0 || env.w_data_q.size() > 0) && waited < 100) begin
      @(posedge env.vif.clk);
      waited++;
      if (env.vif.arready) env.vif.arvalid <= 1'b0;
      if (env.vif.awready) env.vif.awvalid <= 1'b0;
      if (env.vif.wready) env.vif.wvalid <= 1'b0;
    end
    check(waited < 100, "first accesses after reset not answered");
    env.vif.bready <= 1'b0;
    env.vif.rready <= 1'b0;
    env.sink.ready_percent = 60;
    note("first accesses after reset answered");

    // Registers back at reset values, then a fresh run agrees with the model
    env.rd(REG_IRQ_ENABLE, data);
    env.rd(REG_SAMPLE_COUNT_LO, data);
    env.rd(REG_SAMPLE_COUNT_HI, data);
    env.rd(chan_addr(3, CH_COMMAND), data);
    env.rd(REG_MEAS_CONTROL, data);
    env.wr(REG_IRQ_ENABLE, 32'h0);
    env.synth.remove_all();
    traffic(30);
    env.drain();
    check(env.resets >= 2, "reset not seen");
    check(env.sb.n_records > 10, $sformatf("only %0d records", env.sb.n_records));
  endtask
endclass

// Registers, responses, refusals and the interrupt
class spt_test_regs extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 140 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  task read_all_globals();
    logic [31:0] data;
    int unsigned regs[16];
    regs = '{REG_VERSION, REG_BUILD, REG_CONTROL, REG_SAMPLE_COUNT_LO, REG_SAMPLE_COUNT_HI,
             REG_FILL_BLOCK, REG_MEAS_PERIOD, REG_MEAS_FIRST_LO, REG_MEAS_FIRST_HI, REG_MEAS_CONTROL,
             REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CHAN_EVENT_LO, REG_CHAN_EVENT_HI, REG_RECORD_DROPS,
             REG_REFUSAL};
    foreach (regs[k]) env.rd(20'(regs[k]), data);
  endtask

  task expect_cause(int unsigned c, cause_e want, string what);
    logic [31:0] status, refusal, irq_status;
    env.rd(chan_addr(c, CH_COMMAND), status);
    env.rd(REG_REFUSAL, refusal);
    env.rd(REG_IRQ_STATUS, irq_status);
    check(status[7:4] == want, $sformatf("%s: STATUS cause %0d, want %0d", what, status[7:4], want));
    check(refusal[11:8] == want && refusal[5:0] == c,
          $sformatf("%s: REFUSAL %03h, want cause %0d channel %0d", what, refusal[11:0], want, c));
    check(irq_status[IRQ_REFUSED], $sformatf("%s: IRQ_STATUS.REFUSED clear", what));
    env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
  endtask

  function spt_chan plain_channel(int unsigned c);
    spt_chan_scn scn;
    scn = new();
    if (!scn.randomize() with { fast_code == 0; two_epochs == 0; sec_len == 0; })
      $fatal(1, "scenario randomization failed");
    return make_channel(c, scn, gains_wide(), gains_track());
  endfunction

  virtual task run();
    logic [31:0] data, saved;
    logic [1:0] resp;
    spt_chan ch, ch2, bad;
    int unsigned unmapped[9];
    reset_dut();

    // Reset values
    note("reset values");
    read_all_globals();
    for (int c = 0; c < env.num_engines * CHANNELS_PER_ENGINE; c += 7) begin
      env.rd(chan_addr(c, CH_COMMAND), data);
      env.rd(chan_addr(c, CH_LOCK_STATUS), data);
    end

    // Read-write registers, orders of AW and W
    note("read-write registers");
    for (int pass = 0; pass < 3; pass++) begin
      env.axil.order = pass == 0 ? AXIL_ANY_ORDER : (pass == 1 ? AXIL_AW_FIRST : AXIL_W_FIRST);
      env.wr(REG_MEAS_PERIOD, 512 + $urandom_range(0, 100000));
      env.wr(REG_MEAS_FIRST_LO, $urandom);
      env.wr(REG_MEAS_FIRST_HI, $urandom);
      env.wr(REG_IRQ_ENABLE, $urandom);
      env.wr(REG_CONTROL, 32'h0);
      for (int w = 0; w < CFG_WORDS; w++) env.wr(chan_addr(pass, 4 * w), $urandom);
      for (int w = 0; w < 7; w++) env.wr(chan_addr(pass, CH_HO_START + 4 * w), $urandom);
      for (int j = 0; j < 4; j++) env.wr(code_addr(pass, j * 37), $urandom);
      if (env.secondary_enable) env.wr(code_addr(pass, SEC_BASE_WORD + pass), $urandom);
      read_all_globals();
      for (int w = 0; w < CHAN_WORDS; w++) env.rd(chan_addr(pass, 4 * w), data);
      for (int j = 0; j < 4; j++) env.rd(code_addr(pass, j * 37), data);
      if (env.secondary_enable) env.rd(code_addr(pass, SEC_BASE_WORD + pass), data);
    end
    env.axil.order = AXIL_ANY_ORDER;

    // Read-only registers ignore writes
    note("read-only registers");
    env.wr(REG_VERSION, 32'hFFFF_FFFF);
    env.wr(REG_BUILD, 32'hFFFF_FFFF);
    env.wr(REG_FILL_BLOCK, 32'hFFFF_FFFF);
    env.wr(REG_RECORD_DROPS, 32'hFFFF_FFFF);
    env.wr(REG_REFUSAL, 32'hFFFF_FFFF);
    env.wr(chan_addr(0, CH_LOCK_STATUS), 32'hFFFF_FFFF);
    read_all_globals();
    env.rd(chan_addr(0, CH_LOCK_STATUS), data);

    // Unmapped addresses
    note("unmapped addresses");
    unmapped = '{'h0000C, 'h0001C, 'h00048, 'h00FFC, 'h03000, 'h3FFFC, 'h40000 + 4 * 400, 'h60000, 'hFFFFC};
    foreach (unmapped[k]) begin
      env.wr(20'(unmapped[k]), 32'h5A5A_5A5A);
      env.rd(20'(unmapped[k]), data);
    end
    if (!env.secondary_enable) begin
      env.wr(code_addr(1, SEC_BASE_WORD), 32'h1234_5678);
      env.rd(code_addr(1, SEC_BASE_WORD), data);
    end

    // Partial strobes
    note("byte strobes");
    env.wr(REG_MEAS_PERIOD, 32'h0000_0200);
    env.wr(REG_MEAS_PERIOD, 32'h0000_0000, 4'b0001);
    env.wr(REG_MEAS_PERIOD, 32'h0000_0100, 4'b0010);
    env.wr(REG_MEAS_PERIOD, 32'h1234_0000, 4'b1100);
    env.wr(REG_MEAS_PERIOD, 32'h0000_0123);
    env.rd(REG_MEAS_PERIOD, data);
    env.wr(REG_MEAS_FIRST_LO, 32'hA5A5_A5A5, 4'b0101);
    env.wr(REG_MEAS_FIRST_HI, 32'h0F0F_0F0F, 4'b1000);
    env.wr(REG_IRQ_ENABLE, 32'hFFFF_FF00, 4'b1110);
    env.wr(chan_addr(0, CH_SPACING), 32'hDEAD_BEEF, 4'b0110);
    env.wr(chan_addr(0, CH_HO_FRAC), 32'h0BAD_F00D, 4'b1001);
    env.wr(code_addr(0, 0), 32'hFFFF_FFFF, 4'b0111);
    env.wr(code_addr(0, 37), 32'h0000_0000, 4'b1110);
    read_all_globals();
    env.rd(chan_addr(0, CH_SPACING), data);
    env.rd(chan_addr(0, CH_HO_FRAC), data);
    env.rd(code_addr(0, 0), data);
    env.rd(code_addr(0, 37), data);

    // A read and a write of one register in the same cycle
    note("read and write together");
    env.axil.max_delay = 0;
    for (int k = 0; k < 4; k++) begin
      logic [19:0] addr;
      addr = k % 2 == 0 ? 20'(REG_MEAS_FIRST_LO) : chan_addr(2, CH_HO_PHASE);
      fork
        env.wr(addr, $urandom);
        env.rd(addr, data);
      join
    end
    env.axil.max_delay = 3;

    // Sample counter: writable while the intake is off
    note("sample counter");
    env.wr(REG_SAMPLE_COUNT_LO, 32'h1234_5678);
    env.wr(REG_SAMPLE_COUNT_HI, 32'h0000_0009);
    env.rd(REG_SAMPLE_COUNT_LO, data);
    env.rd(REG_SAMPLE_COUNT_HI, data);
    env.rd(REG_FILL_BLOCK, data);
    env.wr(REG_SAMPLE_COUNT_LO, 32'h0);
    env.wr(REG_SAMPLE_COUNT_HI, 32'h0);
    env.rd(REG_SAMPLE_COUNT_LO, data);
    env.rd(REG_SAMPLE_COUNT_HI, data);

    // Interrupt on a refusal; the refused START leaves the channel alone
    note("refusals and the interrupt");
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_REFUSED);
    env.check_irq("before any refusal");
    ch = plain_channel(4);
    write_cfg(ch);
    ch.handover(2);
    write_handover(ch);
    command(ch.channel, OP_START);
    expect_cause(ch.channel, CAUSE_CONFIG, "START without a commit");
    env.check_irq("after clearing REFUSED");
    command(ch.channel, OP_START);
    env.check_irq("after a refused START");
    env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_REFUSED);
    env.check_irq("after clearing REFUSED");

    // COMMIT refused with CONFIG, one rule at a time
    begin
      int unsigned bad_word[7];
      logic [31:0] bad_value[7];
      bad_word = '{CH_CODE / 4, CH_CODE / 4, CH_CODE / 4, CH_INTEG / 4, CH_INTEG / 4, CH_SPACING / 4, CH_MODE / 4};
      bad_value = '{{2'd0, 14'd63, 2'd0, 14'd0}, {2'd0, 14'd63, 2'd0, 14'd10231},
                    {2'd0, 14'd62, 2'd0, 14'd63}, {4'd0, 12'd0, 8'd1, 8'd0},
                    {4'd0, 12'd2049, 8'd1, 8'd1}, 32'h8000_0000, {24'd0, 4'd3, 3'd0, 1'b1}};
      foreach (bad_word[k]) begin
        env.wr(chan_addr(ch.channel, 4 * bad_word[k]), bad_value[k]);
        command(ch.channel, OP_COMMIT);
        expect_cause(ch.channel, CAUSE_CONFIG, $sformatf("COMMIT with word %0d = %08h", bad_word[k], bad_value[k]));
        env.wr(chan_addr(ch.channel, 4 * bad_word[k]), ch.cfg[bad_word[k]]);
      end
    end

    // Sine-BOC rules on another idle channel: M, and kappa against the spacing
    begin
      spt_chan boc;
      logic [31:0] st0, st1;
      boc = plain_channel(6);
      write_cfg(boc);
      // Sweep of 38 steps of 5461 (2^-16 chip): the widest legal step at M 6 and pull-in kappa 0
      env.wr(mon_addr(boc.channel, MON_REC0), {4'd3, 4'd2, 8'd38, 16'd5461});
      env.rd(chan_addr(boc.channel, CH_COMMAND), st0);
      env.wr(chan_addr(boc.channel, CH_MODE), {24'd0, 4'd6, 3'd0, 1'b1});
      env.wr(chan_addr(boc.channel, CH_SPACING), 32'h3000_0000);
      command(boc.channel, OP_COMMIT);
      expect_cause(boc.channel, CAUSE_CONFIG, "sine-BOC M 6 with spacing 0x30000000");
      env.wr(chan_addr(boc.channel, CH_SPACING), 32'h1000_0000);
      env.wr(chan_addr(boc.channel, CH_KAPPA), {8'd0, 8'd0, 8'd200, 8'd0});
      command(boc.channel, OP_COMMIT);
      expect_cause(boc.channel, CAUSE_CONFIG, "sine-BOC M 6 spacing 0x10000000 with TRACK kappa 200");
      env.wr(chan_addr(boc.channel, CH_KAPPA), {8'd0, 8'd0, 8'd0, 8'd200});
      command(boc.channel, OP_COMMIT);
      expect_cause(boc.channel, CAUSE_CONFIG, "sine-BOC M 6 spacing 0x10000000 with PULL kappa 200");
      env.wr(chan_addr(boc.channel, CH_KAPPA), 32'h0);
      env.wr(chan_addr(boc.channel, CH_MODE), {24'd0, 4'd14, 3'd0, 1'b1});
      command(boc.channel, OP_COMMIT);
      expect_cause(boc.channel, CAUSE_CONFIG, "sine-BOC M 14");
      env.wr(chan_addr(boc.channel, CH_MODE), {24'd0, 4'd6, 3'd0, 1'b1});
      command(boc.channel, OP_COMMIT);
      env.rd(chan_addr(boc.channel, CH_COMMAND), st1);
      check(st1[11:8] == st0[11:8] + 4'd1, $sformatf("valid sine-BOC commit: generation %0d after %0d", st1[11:8], st0[11:8]));
      if (!env.secondary_enable) begin
        env.wr(chan_addr(boc.channel, CH_INTEG), {4'd0, 12'd5, 8'd1, 8'd1});
        command(boc.channel, OP_COMMIT);
        expect_cause(boc.channel, CAUSE_CONFIG, "SEC_LEN 5 without the secondary code");
      end
    end

    // Two commits on an idle channel are both accepted
    command(ch.channel, OP_COMMIT);
    command(ch.channel, OP_COMMIT);
    env.rd(chan_addr(ch.channel, CH_COMMAND), data);
    check(data[11:8] == 4'd2, $sformatf("generation %0d after two commits, want 2", data[11:8]));

    // START refused: handover fields out of range, then late
    begin
      int unsigned ho_word[4];
      logic [31:0] ho_value[4];
      ho_word = '{CH_HO_CHIP, CH_HO_CHIP, CH_HO_COUNTS, CH_HO_COUNTS};
      ho_value = '{{2'd0, 14'd0, 2'd0, 14'(ch.code_len)}, {2'd0, 14'(ch.epoch_len), 2'd0, 14'd0},
                   {5'd0, 11'd0, 8'd0, 8'd1}, {5'd0, 11'd1, 8'd0, 8'd0}};
      ch.handover(2);
      write_handover(ch);
      foreach (ho_word[k]) begin
        env.wr(chan_addr(ch.channel, ho_word[k]), ho_value[k]);
        command(ch.channel, OP_START);
        expect_cause(ch.channel, CAUSE_CONFIG, $sformatf("START with handover word %02h = %08h", ho_word[k], ho_value[k]));
        write_handover(ch);
      end
    end
    ch.handover(0);
    write_handover(ch);
    command(ch.channel, OP_START);
    expect_cause(ch.channel, CAUSE_START_LATE, "START for the block being filled");

    // COMMAND without strobe 0 does nothing
    env.wr(chan_addr(ch.channel, CH_COMMAND), 32'h2, 4'b1110);
    env.rd(chan_addr(ch.channel, CH_COMMAND), data);
    check(!data[0], "COMMAND acted on without wstrb[0]");

    // Parity: a configuration word and a code word written with bad parity
    note("parity");
    env.wr(REG_CONTROL, 32'h2);
    env.wr(chan_addr(ch.channel, CH_AID), ch.cfg[CH_AID / 4]);
    env.wr(code_addr(ch.channel, 300), 32'hCAFE_0001);
    env.wr(REG_CONTROL, 32'h0);
    env.rd(code_addr(ch.channel, 300), data);
    command(ch.channel, OP_COMMIT);
    expect_cause(ch.channel, CAUSE_PARITY, "COMMIT with a bad-parity word");
    env.wr(chan_addr(ch.channel, CH_AID), ch.cfg[CH_AID / 4]);
    env.wr(code_addr(ch.channel, 300), 32'hCAFE_0002);
    env.rd(code_addr(ch.channel, 300), data);

    // Running channel: commit busy, refused changes, then a parity stop on another channel
    note("running channel: commit busy");
    setup_channel(ch);
    start_channel(ch, 2);
    bad = plain_channel(ch.channel + 1);
    env.wr(REG_CONTROL, 32'h2);
    env.wr(code_addr(bad.channel, 1), bad.sig.code_word(1));
    env.wr(REG_CONTROL, 32'h0);
    write_cfg(bad);
    command(bad.channel, OP_COMMIT);
    env.wr(code_addr(bad.channel, 0), bad.sig.code_word(0));
    env.wr(REG_IRQ_ENABLE, 32'h1F);
    env.start_intake();
    env.wait_blocks(4);
    bad.handover(int'(env.model.fill_block()) + 2);
    write_handover(bad);
    command(bad.channel, OP_START);
    env.wait_blocks(16);
    env.wait_late_window();
    env.rd(chan_addr(ch.channel, CH_COMMAND), data);
    check(data[0], "channel not running 16 blocks after its start");
    saved = ch.cfg[CH_CODE / 4];
    env.wr(chan_addr(ch.channel, CH_CODE), {2'd0, 14'(ch.epoch_len), 2'd0, 14'(ch.code_len + 1)});
    command(ch.channel, OP_COMMIT);
    expect_cause(ch.channel, CAUSE_CONFIG, "COMMIT changing CODE while running");
    env.wr(chan_addr(ch.channel, CH_CODE), saved);
    env.wait_late_window();
    env.wr(chan_addr(ch.channel, CH_MON1), 32'd6000);
    command(ch.channel, OP_COMMIT);
    command(ch.channel, OP_COMMIT);
    expect_cause(ch.channel, CAUSE_BUSY, "second COMMIT while busy");
    env.wr_resp(chan_addr(ch.channel, CH_MON1), 32'd7000, 4'hF, resp);
    check(resp == RESP_SLVERR, "configuration write while busy not refused");
    env.rd(chan_addr(ch.channel, CH_MON1), data);
    check(data == 32'd6000, $sformatf("MON1 %0d after a refused write, want 6000", data));
    // Busy until a dump of the new generation is processed, seen once a block
    for (int k = 0; k < 12; k++) begin
      env.wait_late_window();
      env.rd(chan_addr(ch.channel, CH_COMMAND), data);
      if (k == 0) check(data[1], "COMMIT_BUSY clear one block after the commit");
    end
    check(!data[1], "COMMIT_BUSY still set 12 blocks after the commit");
    env.wr_resp(chan_addr(ch.channel, CH_MON1), 32'd5243, 4'hF, resp);
    check(resp == RESP_OKAY, "configuration write refused after the commit completed");

    // The parity stop: channel idle, CHAN_EVENT and IRQ PARITY
    note("parity stop of a running channel");
    read_all_globals();
    env.rd(chan_addr(bad.channel, CH_COMMAND), data);
    check(!data[0] && data[7:4] == CAUSE_PARITY, $sformatf("bad-parity channel status %08h", data));
    env.check_irq("after the parity stop");
    env.wr(REG_CHAN_EVENT_LO, 32'h0);
    env.wr(REG_CHAN_EVENT_LO, 32'h1 << bad.channel);
    env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY);
    read_all_globals();
    env.check_irq("after clearing the events");

    // STOP, and the measurement period rules
    env.wait_late_window();
    command(ch.channel, OP_STOP);
    env.wait_blocks(2);
    env.rd(chan_addr(ch.channel, CH_COMMAND), data);
    env.wr(REG_MEAS_PERIOD, 32'd511);
    env.wr(REG_MEAS_PERIOD, 32'd1);
    env.wr(REG_MEAS_PERIOD, 32'd0);
    env.rd(REG_MEAS_PERIOD, data);
    env.wr(REG_SAMPLE_COUNT_LO, 32'h0);
    env.drain();
    read_all_globals();
    env.wr(REG_IRQ_ENABLE, 32'h0);
    env.check_irq("with every cause disabled");
  endtask
endclass

// Every engine and channel running for a few blocks
class spt_test_full extends spt_test;
  int unsigned run_blocks;

  function new(spt_env env, string name, int unsigned run_blocks);
    super.new(env, name);
    this.run_blocks = run_blocks;
    max_cycles = longint'(run_blocks + 30) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned total;
    reset_dut();
    env.axil.max_delay = 1;
    for (int c = 0; c < env.num_engines * CHANNELS_PER_ENGINE; c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { fast_code == (c % 3 == 2); two_epochs == 0; })
        $fatal(1, "scenario randomization failed");
      ch = make_channel(c, scn, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, 3);
      chans.push_back(ch);
    end
    note($sformatf("%0d channels started", chans.size()));
    setup_meas(3 * BLOCK_SAMPLES + 100, BLOCK_SAMPLES);
    env.axil.max_delay = 3;
    env.start_intake();
    env.wait_blocks(run_blocks);
    env.drain();
    for (int c = 0; c < env.num_engines * CHANNELS_PER_ENGINE; c += 5) read_channel_state('{c});
    total = 0;
    foreach (chans[k]) begin
      check(env.sb.seen_dump_tags[chans[k].channel].size() >= 1,
            $sformatf("channel %0d: no dump", chans[k].channel));
      total += env.sb.seen_rec[chans[k].channel].size();
    end
    check(total >= chans.size() * (run_blocks - 5), $sformatf("%0d records in all", total));
    note($sformatf("%0d records, %0d dump-bus records, %0d updates", total, env.sb.n_dumps, env.sb.n_updates));
  endtask
endclass

// Stream stalled long enough to lose records
class spt_test_record_loss extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 80 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    int unsigned at_stall;
    logic [31:0] data;
    reset_dut();
    env.sb.allow_loss = env.num_engines == 1;
    check(env.num_engines == 1, "record loss is checked with one engine");
    for (int c = 0; c < CHANNELS_PER_ENGINE; c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { fast_code == c[0]; }) $fatal(1, "scenario randomization failed");
      ch = make_channel(c, scn, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, 2);
    end
    setup_meas(2 * BLOCK_SAMPLES + 5, BLOCK_SAMPLES);
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_RECORD_LOSS);
    env.start_intake();
    env.wait_blocks(6);
    env.wait_late_window();
    at_stall = env.sb.n_records;
    env.sink.ready_percent = 0;
    note($sformatf("stream stalled after %0d records", at_stall));
    env.wait_blocks(14);
    env.sink.ready_percent = 80;
    env.wait_blocks(8);
    env.drain();
    note($sformatf("%0d records seen, %0d lost, %0d kept after the stall before the first loss",
                   env.sb.n_records, env.sb.drops, env.sb.kept_before_first_drop - at_stall));
    check(env.sb.drops > 0, "no record lost");
    check(env.sb.kept_before_first_drop - at_stall >= 64,
          $sformatf("first loss after %0d records in the FIFO", env.sb.kept_before_first_drop - at_stall));
    env.rd(REG_RECORD_DROPS, data);
    env.rd(REG_IRQ_STATUS, data);
    env.check_irq("after record loss");
    env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_RECORD_LOSS);
    env.check_irq("after clearing RECORD_LOSS");
  endtask
endclass

// An engine overrun by a burst of samples, then the channels restarted
class spt_test_overrun extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 120 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    longint unsigned block;
    bit clear;
    logic [31:0] data;
    reset_dut();
    for (int c = 0; c < CHANNELS_PER_ENGINE; c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { fast_code == 0; two_epochs == 0; }) $fatal(1, "scenario randomization failed");
      ch = new(c);
      ch.integ_epochs = 8;
      ch.build(scn, env.synth, env.secondary_enable, gains_wide(), gains_track());
      setup_channel(ch);
      start_channel(ch, 2);
      chans.push_back(ch);
    end
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_OVERRUN);
    env.start_intake();
    env.wait_blocks(6);

    // A block with no integration boundary of any channel near it
    block = env.model.fill_block() + 2;
    do begin
      clear = 1'b1;
      block++;
      foreach (chans[k]) begin
        longint e;
        e = chans[k].next_boundary(longint'(block - 2) * BLOCK_SAMPLES);
        if (e < longint'(block + 3) * BLOCK_SAMPLES) clear = 1'b0;
      end
    end while (!clear);
    note($sformatf("burst fills block %0d", block + 1));

    // The block after it arrives at one sample every 4 cycles
    while (env.model.fill_block() != block + 1) @(posedge env.vif.clk);
    env.sample_period = 4;
    while (env.model.fill_block() != block + 2) @(posedge env.vif.clk);
    env.sample_period = CYCLES_PER_SAMPLE;
    check(env.model.overruns == 1, $sformatf("%0d overruns predicted, want 1", env.model.overruns));
    env.wait_late_window();

    // Every channel of the engine idle with cause OVERRUN
    for (int c = 0; c < CHANNELS_PER_ENGINE; c++) begin
      env.rd(chan_addr(c, CH_COMMAND), data);
      check(!data[0] && data[7:4] == CAUSE_OVERRUN, $sformatf("channel %0d status %08h after the overrun", c, data));
    end
    env.rd(REG_CHAN_EVENT_LO, data);
    env.rd(REG_IRQ_STATUS, data);
    env.check_irq("after the overrun");
    env.wr(REG_CHAN_EVENT_LO, 32'hFF);
    env.wr(REG_IRQ_STATUS, 32'h1 << IRQ_OVERRUN);
    env.rd(REG_IRQ_STATUS, data);
    env.check_irq("after clearing the overrun");

    // Two channels again, and the model still agrees
    setup_meas(env.model.sample_count + 3 * BLOCK_SAMPLES, BLOCK_SAMPLES + 100);
    start_channel(chans[2], int'(env.model.fill_block()) + 2);
    start_channel(chans[5], int'(env.model.fill_block()) + 2);
    env.wait_blocks(30);
    env.drain();
    check(env.sb.n_records >= 20, $sformatf("only %0d records after the restart", env.sb.n_records));
  endtask
endclass
