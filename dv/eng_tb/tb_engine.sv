// Correlator engine testbench

module tb_engine #(
  parameter int ENGINE_INDEX = 0,
  parameter int VEVL_ENABLE = 1,
  parameter int SECONDARY_ENABLE = 1
);
  import spt_pkg::*;
  import spt_eng_model_pkg::*;
  import eng_tb_pkg::*;

  localparam int WORDS_PER_BLOCK = BLOCK_SAMPLES / 4;
  localparam int NORMAL_GAP = 40;
  localparam int FAST_GAP = 16;
  localparam int BLOCK_CYCLES = WORDS_PER_BLOCK * NORMAL_GAP;
  localparam int QUIET_START = 4400;
  localparam int SLOT_CYCLES = 528;
  localparam int GRANT_TIMEOUT = 4000;

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Engine and its interfaces
  spt_block_if block_bus (.clk(clk), .rst_n(rst_n));
  spt_meas_if  meas_bus  (.clk(clk), .rst_n(rst_n));
  spt_host_if  host_bus  (.clk(clk), .rst_n(rst_n));
  spt_dump_if  dump_bus  (.clk(clk), .rst_n(rst_n));
  spt_upd_if   upd_bus   (.clk(clk), .rst_n(rst_n));

  spt_engine #(
    .ENGINE_INDEX(ENGINE_INDEX),
    .VEVL_ENABLE(VEVL_ENABLE),
    .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .block(block_bus),
    .meas(meas_bus),
    .host(host_bus),
    .dump(dump_bus),
    .upd(upd_bus)
  );

  // Update waiting to be written to the engine
  typedef struct {
    nco_upd_t                upd;
    int                      block;
    logic [SAMPLE_TAG_W-1:0] sample;
    longint                  due;
    bit                      after_dump;
    bit                      stale;
    bit                      just_in_time;
  } ticket_t;

  // Test state
  spt_eng_model  model;
  eng_scoreboard sb;
  eng_signal     sig;
  eng_chan_plan  plan[CHANNELS_PER_ENGINE];
  logic [SESSION_W-1:0] session[CHANNELS_PER_ENGINE];
  logic [GEN_W-1:0]     gen[CHANNELS_PER_ENGINE];
  logic [BLOCK_TAG_W-1:0] tag0;
  string  test_name;
  int     num_blocks;
  longint watchdog_limit;
  int     handovers;
  longint handover_at[int];
  int     fill_block;
  int     fill_word;
  int     gap_of_block[int];
  bit     pa_first;
  longint pa;
  int     prev_running;
  longint model_samples[CHANNELS_PER_ENGINE];
  dump_rec_t block_recs[$];

  // Measurement sequence
  bit                      meas_on;
  logic [SAMPLE_TAG_W-1:0] meas_next;
  longint                  meas_period;

  // Update rule
  bit      upd_enable;
  longint  rate_span;
  longint  crate_span;
  int      step_pct;
  int      jit_pct;
  bit      jit_block[int];
  int      jit_sent;
  int      upd_sent;
  int      steps_sent;
  int      stale_sent;
  ticket_t tickets[$];

  // Dump backpressure
  bit bp_enable;
  int bp_low_pct;
  int bp_burst_max;
  int bp_burst_inv;
  int bp_burst_left;
  bit drain;

  // First sample a bad code word can affect
  logic [SAMPLE_TAG_W-1:0] parity_from;

  // Test-specific checks
  int checks_run;

  // Print and count a testbench failure
  function automatic void tb_fail(string msg);
    sb.fail(msg);
  endfunction

  // Count a test-specific check
  function automatic void tb_check(bit ok, string msg);
    checks_run++;
    if (!ok) tb_fail(msg);
  endfunction

  // Drive the measurement broadcast from the sequence
  assign meas_bus.meas_valid = meas_on;
  assign meas_bus.meas_sample = meas_next;

  // Intake: samples four to a word, one word every gap cycles

  // Hand block bi over: power average, model, expected records, updates
  function automatic void handover(int bi, logic [BLOCK_TAG_W-1:0] tag,
                                   logic [7:0] smp[BLOCK_SAMPLES]);
    dump_rec_t recs[$];
    longint since;
    int running_now;

    pa = power_step(pa_first, pa, block_power(smp));
    pa_first = 1'b0;
    block_bus.block_ready <= 1'b1;
    block_bus.block_tag <= tag;
    block_bus.power_avg <= POWER_W'(pa);

    // The engine needs at least 512 cycles for each running slot
    if (bi > 0) begin
      since = cycle - handover_at[bi-1];
      if (since < longint'(BLOCK_SAMPLES) * prev_running) begin
        $display("[%0d] block %0d handed over %0d cycles after the last, %0d slots running: overrun",
                 cycle, bi, since, prev_running);
        model.overrun();
        sb.overrun(bi - 1, cycle);
      end else if (since < longint'(SLOT_CYCLES) * prev_running + 64) begin
        tb_fail($sformatf("block %0d: hand-over gap %0d cycles is neither overrun nor safe", bi, since));
      end
    end
    handover_at[bi] = cycle;
    sb.handover_at[bi] = cycle;

    model.process_block(tag, smp, meas_on, meas_next, POWER_W'(pa), recs);
    block_recs = recs;

    // Expected records, and an update for every dump of a current session
    foreach (recs[i]) begin
      int slot;
      slot = int'(recs[i].channel) % CHANNELS_PER_ENGINE;
      sb.push(recs[i], bi);
      if (upd_enable && recs[i].kind == REC_DUMP && recs[i].session == session[slot])
        make_ticket(recs[i], bi);
    end

    // Every-sample-once hook of the model
    running_now = 0;
    foreach (model.corr_samples[s]) begin
      model_samples[s] += model.corr_samples[s];
      if (model.corr_samples[s] > 0) running_now++;
    end
    prev_running = running_now;

    // Error stops end the session, as the register unit does
    foreach (model.events[i]) begin
      session[model.events[i].slot]++;
      $display("[%0d] model: slot %0d stops with cause %s in block %0d", cycle,
               model.events[i].slot, model.events[i].cause.name(), bi);
    end
    sb.expect_events(model.events);
    model.events.delete();

    // A bad word may be read early: records near its first use are optional
    foreach (model.parity_notes[i]) begin
      logic [SAMPLE_TAG_W-1:0] from;
      logic [SAMPLE_TAG_W-1:0] diff;
      from = model.parity_notes[i].first_use - SAMPLE_TAG_W'(model.parity_notes[i].lead);
      diff = from - parity_from;
      if (diff[SAMPLE_TAG_W-1]) from = parity_from;
      sb.mark_optional(model.parity_notes[i].slot, from, model.parity_notes[i].first_use);
    end
    model.parity_notes.delete();

    handovers = bi + 1;
    if (bi % 4 == 0 || bi == num_blocks - 1)
      $display("[%0d] block %0d (tag %h) handed over: %0d records matched, %0d pending, %0d events, %0d updates, %0d errors",
               cycle, bi, tag, sb.matched, sb.pending(), sb.events_matched, upd_sent, sb.errors);
  endfunction

  // Advance the measurement sequence after a hand-over
  function automatic void meas_advance(logic [BLOCK_TAG_W-1:0] tag);
    if (meas_on && !block_before(tag, meas_next[SAMPLE_TAG_W-1:OFFSET_W]))
      meas_next = meas_next + SAMPLE_TAG_W'(meas_period);
  endfunction

  task automatic run_blocks();
    for (int bi = 0; bi < num_blocks; bi++) begin
      logic [7:0] smp[BLOCK_SAMPLES];
      logic [BLOCK_TAG_W-1:0] tag;
      int gap;
      tag = tag0 + BLOCK_TAG_W'(bi);
      gap = gap_of_block.exists(bi) ? gap_of_block[bi] : NORMAL_GAP;
      sig.make_block(longint'(bi) * BLOCK_SAMPLES, smp);
      fill_block = bi;
      for (int w = 0; w < WORDS_PER_BLOCK; w++) begin
        fill_word = w;
        repeat (gap - 1) @(negedge clk);
        block_bus.wr_en <= 1'b1;
        block_bus.wr_addr <= {tag[0], 7'(w)};
        block_bus.wr_data <= {smp[4*w+3], smp[4*w+2], smp[4*w+1], smp[4*w]};
        if (w == WORDS_PER_BLOCK - 1) handover(bi, tag, smp);
        @(negedge clk);
        block_bus.wr_en <= 1'b0;
        block_bus.block_ready <= 1'b0;
        if (w == WORDS_PER_BLOCK - 1) meas_advance(tag);
      end
    end
    fill_block = num_blocks;
  endtask

  // Loop processor stand-in: one update for every dump

  function automatic void make_ticket(dump_rec_t rec, int bi);
    ticket_t t;
    longint step;
    t.upd = '0;
    t.upd.slot = SLOT_W'(int'(rec.channel) % CHANNELS_PER_ENGINE);
    t.upd.session = rec.session;
    t.upd.apply_block = rec.sample[SAMPLE_TAG_W-1:OFFSET_W] + 32'd2;
    t.upd.code_rate = 32'(longint'(rec.code_rate) + rand_int(-rate_span, rate_span));
    t.upd.carrier_rate = 32'(longint'(rec.carrier_rate) + rand_int(-crate_span, crate_span));
    step = 0;
    if (step_pct > 0 && rand_int(0, 99) < step_pct) step = rand_int(-(64'sd1 <<< 33), (64'sd1 <<< 33) - 1);
    t.upd.code_step = 34'(step);
    t.block = bi;
    t.sample = rec.sample;
    t.stale = 1'b0;
    t.after_dump = $urandom_range(1);
    t.due = t.after_dump ? -1 : handover_at[bi] + rand_int(QUIET_START, 2 * BLOCK_CYCLES - 1500);

    // Some updates arrive a few cycles before their apply block is handed over
    t.just_in_time = 1'b0;
    if (jit_pct > 0 && rand_int(0, 99) < jit_pct && !jit_block.exists(bi + 2)) begin
      jit_block[bi + 2] = 1'b1;
      t.just_in_time = 1'b1;
      t.after_dump = 1'b0;
      t.due = handover_at[bi] + 2 * BLOCK_CYCLES - rand_int(20, 30);
    end
    tickets.push_back(t);
  endfunction

  // An update of a session the context does not hold, written at once
  function automatic void make_stale(int slot, logic [SESSION_W-1:0] stale_session, int apply);
    ticket_t t;
    t.upd = '0;
    t.upd.slot = SLOT_W'(slot);
    t.upd.session = stale_session;
    t.upd.apply_block = tag0 + BLOCK_TAG_W'(apply);
    t.upd.code_rate = $urandom;
    t.upd.carrier_rate = $urandom;
    t.upd.code_step = 34'sh1_0000_0000;
    t.block = apply - 2;
    t.sample = '0;
    t.stale = 1'b1;
    t.after_dump = 1'b0;
    t.just_in_time = 1'b0;
    t.due = cycle;
    tickets.push_back(t);
  endfunction

  // An accepted dump releases its update
  function automatic void ticket_on_dump(dump_rec_t rec);
    foreach (tickets[i]) begin
      if (tickets[i].after_dump && tickets[i].due < 0 && tickets[i].sample == rec.sample &&
          tickets[i].upd.slot == SLOT_W'(int'(rec.channel) % CHANNELS_PER_ENGINE))
        tickets[i].due = cycle + rand_int(16, 300);
    end
  endfunction

  task automatic update_driver();
    int wait_cycles;
    wait_cycles = 0;
    forever begin
      int pick;
      @(negedge clk);
      upd_bus.valid <= 1'b0;

      // Fall back when the dump does not come, hurry before the apply block
      foreach (tickets[i]) begin
        if (tickets[i].due < 0 && cycle >= handover_at[tickets[i].block] + QUIET_START + 600)
          tickets[i].due = cycle;
        if (!tickets[i].just_in_time && (fill_block > tickets[i].block + 2 ||
            (fill_block == tickets[i].block + 2 && fill_word >= 100)))
          tickets[i].due = 0;
      end
      if (wait_cycles > 0) begin
        wait_cycles--;
        continue;
      end

      // Send the earliest one that is due
      pick = -1;
      foreach (tickets[i]) begin
        if (tickets[i].due >= 0 && tickets[i].due <= cycle &&
            (pick < 0 || tickets[i].due < tickets[pick].due))
          pick = i;
      end
      if (pick >= 0) begin
        ticket_t t;
        int slot;
        t = tickets[pick];
        tickets.delete(pick);
        slot = int'(t.upd.slot);
        if (!t.stale && t.upd.session != session[slot]) continue;
        if (!t.stale && handovers > t.block + 2)
          tb_fail($sformatf("update of slot %0d for block %0d sent after its hand-over", slot, t.block + 2));
        if (t.just_in_time) begin
          jit_sent++;
          $display("[%0d] update of slot %0d sent %0d cycles before block %0d is handed over", cycle, slot,
                   handover_at[t.block] + 2 * BLOCK_CYCLES - cycle, t.block + 2);
        end
        upd_bus.valid <= 1'b1;
        upd_bus.upd <= t.upd;
        model.update(t.upd);
        if (t.stale) begin
          stale_sent++;
        end else begin
          upd_sent++;
          if (t.upd.code_step != 0) steps_sent++;
          sb.rates_from(slot, t.upd.session, t.block + 2, longint'(t.upd.code_rate),
                        longint'(unsigned'(t.upd.carrier_rate)));
        end
        wait_cycles = 15;
      end
    end
  endtask

  // Host side: code RAM and commands

  task automatic code_write(int slot, int word, logic [31:0] data, bit inject);
    longint start;
    @(negedge clk);
    host_bus.code_req <= 1'b1;
    host_bus.code_write <= 1'b1;
    host_bus.code_addr <= {SLOT_W'(slot), CODE_WORD_ADDR_W'(word)};
    host_bus.code_wdata <= data;
    host_bus.code_inject <= inject;
    start = cycle;
    @(posedge clk);
    while (host_bus.code_grant !== 1'b1) begin
      if (cycle - start > GRANT_TIMEOUT) begin
        tb_fail($sformatf("code write slot %0d word %0d: no grant in %0d cycles", slot, word, GRANT_TIMEOUT));
        break;
      end
      @(posedge clk);
    end
    model.write_code(slot, word, data, inject);
    @(negedge clk);
    host_bus.code_req <= 1'b0;
    host_bus.code_write <= 1'b0;
    host_bus.code_inject <= 1'b0;
  endtask

  task automatic code_read_check(int slot, int word);
    longint start;
    @(negedge clk);
    host_bus.code_req <= 1'b1;
    host_bus.code_write <= 1'b0;
    host_bus.code_addr <= {SLOT_W'(slot), CODE_WORD_ADDR_W'(word)};
    start = cycle;
    @(posedge clk);
    while (host_bus.code_grant !== 1'b1) begin
      if (cycle - start > GRANT_TIMEOUT) begin
        tb_fail($sformatf("code read slot %0d word %0d: no grant", slot, word));
        break;
      end
      @(posedge clk);
    end
    @(negedge clk);
    host_bus.code_req <= 1'b0;
    start = cycle;
    @(posedge clk);
    while (host_bus.code_rvalid !== 1'b1) begin
      if (cycle - start > 200) begin
        tb_fail($sformatf("code read slot %0d word %0d: no read data", slot, word));
        return;
      end
      @(posedge clk);
    end
    checks_run++;
    if (host_bus.code_rdata !== model.chan[slot].code[word] || host_bus.code_rerr !== model.chan[slot].code_bad[word])
      tb_fail($sformatf("code read slot %0d word %0d: got %h err %b, exp %h err %b", slot, word,
                        host_bus.code_rdata, host_bus.code_rerr, model.chan[slot].code[word],
                        model.chan[slot].code_bad[word]));
    else
      $display("[%0d] code read slot %0d word %0d: %h err %b", cycle, slot, word, host_bus.code_rdata,
               host_bus.code_rerr);
  endtask

  task automatic send_cmd(host_cmd_t c);
    @(negedge clk);
    host_bus.cmd_valid <= 1'b1;
    host_bus.cmd <= c;
    model.command(c);
    @(negedge clk);
    host_bus.cmd_valid <= 1'b0;
  endtask

  task automatic config_channel(int slot, eng_cfg_t cfg);
    host_cmd_t c;
    gen[slot]++;
    c = '0;
    c.kind = CMD_CONFIG;
    c.slot = SLOT_W'(slot);
    c.gen = gen[slot];
    c.cfg = cfg;
    $display("[%0d] CONFIG slot %0d gen %0d: code %0d epoch %0d integ %0d sec %0d boc %0d M %0d spacing %h",
             cycle, slot, gen[slot], cfg.code_len, cfg.epoch_len, cfg.integ_epochs, cfg.sec_len,
             cfg.boc, cfg.boc_m, cfg.half_spacing);
    send_cmd(c);
  endtask

  task automatic start_channel(int slot, int start_block, bit send_config);
    host_cmd_t c;
    if (send_config) config_channel(slot, plan[slot].cfg());
    session[slot]++;
    c = '0;
    c.kind = CMD_START;
    c.slot = SLOT_W'(slot);
    c.session = session[slot];
    c.init = plan[slot].init();
    c.start_block = tag0 + BLOCK_TAG_W'(start_block);
    plan[slot].signal_start = longint'(start_block) * BLOCK_SAMPLES;
    sb.session_start(slot, session[slot], start_block, plan[slot].rate, plan[slot].crate & 64'hFFFF_FFFF);
    $display("[%0d] START slot %0d session %0d at block %0d: chip %0d frac %h rate %h crate %0d ecount %0d sec %0d",
             cycle, slot, session[slot], start_block, plan[slot].chip, plan[slot].frac, plan[slot].rate,
             plan[slot].crate, plan[slot].ecount, plan[slot].sec);
    send_cmd(c);
  endtask

  task automatic stop_channel(int slot);
    host_cmd_t c;
    session[slot]++;
    c = '0;
    c.kind = CMD_STOP;
    c.slot = SLOT_W'(slot);
    c.session = session[slot];
    sb.host_stop_sent[slot] = 1'b1;
    $display("[%0d] STOP slot %0d session %0d", cycle, slot, session[slot]);
    send_cmd(c);
  endtask

  // Wait for the quiet part of block bi, after every slot has been loaded
  task automatic wait_quiet(int bi);
    wait (handovers > bi);
    while (cycle < handover_at[bi] + QUIET_START) @(negedge clk);
    if (handovers > bi + 1) tb_fail($sformatf("test step for block %0d came too late", bi));
  endtask

  // Draw a channel and add its signal to the input
  function automatic void new_plan(int slot, bit allow_boc, bit fast, int code_lo, int code_hi,
                                   int sec_lo, int sec_hi, bit steps);
    if (SECONDARY_ENABLE == 0) sec_hi = 0;
    plan[slot].draw(allow_boc, fast, code_lo, code_hi, sec_lo, sec_hi, steps);
    sig.add(plan[slot]);
  endfunction

  // New handover state for a restart, same lengths
  function automatic void redraw_state(int slot);
    eng_chan_plan p;
    p = plan[slot];
    p.crate = longint'(rand_real(-5000.0, 5000.0) / 38.4e6 * 4294967296.0);
    p.phi = $urandom;
    p.chip = rand_int(0, p.code_len - 1);
    p.frac = $urandom;
    p.echip = p.chip % p.epoch_len;
    p.ecount = rand_int(0, p.integ_epochs - 1);
    p.sec = (p.sec_len > 0) ? rand_int(0, p.sec_len - 1) : 0;
  endfunction

  // Meas sequence from a block on
  function automatic void meas_start(int block, int offset, longint period);
    meas_on = 1'b1;
    meas_next = {tag0 + BLOCK_TAG_W'(block), OFFSET_W'(offset)};
    meas_period = period;
  endfunction

  // Monitors

  dump_rec_t held_rec;
  bit        held;

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(dump_bus.valid) || $isunknown(host_bus.evt_valid))
        tb_fail($sformatf("[%0d] dump valid or event valid unknown", cycle));
      if (held && (dump_bus.valid !== 1'b1 || dump_bus.rec !== held_rec))
        tb_fail($sformatf("[%0d] record withdrawn or changed while ready was low", cycle));
      held = dump_bus.valid === 1'b1 && dump_bus.ready !== 1'b1;
      held_rec = dump_bus.rec;
      if (dump_bus.valid === 1'b1 && dump_bus.ready === 1'b1) begin
        sb.check_record(dump_bus.rec, cycle);
        if (dump_bus.rec.kind == REC_DUMP) ticket_on_dump(dump_bus.rec);
      end
      if (host_bus.evt_valid === 1'b1) sb.check_event(host_bus.evt, cycle);
    end else begin
      held = 1'b0;
    end
  end

  // Ready with short gaps and now and then a long stall
  always @(negedge clk) begin
    if (drain || !bp_enable) begin
      dump_bus.ready <= 1'b1;
    end else if (bp_burst_left > 0) begin
      bp_burst_left--;
      dump_bus.ready <= 1'b0;
    end else if ($urandom_range(bp_burst_inv - 1) == 0) begin
      bp_burst_left = $urandom_range(bp_burst_max, 1);
      dump_bus.ready <= 1'b0;
    end else begin
      dump_bus.ready <= ($urandom_range(99) >= bp_low_pct);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Tests
  `include "eng_tb_tests.svh"

  // Main

  task automatic load_code();
    int words;
    words = (SECONDARY_ENABLE != 0) ? ALL_CODE_WORDS : CODE_WORDS;
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++)
      for (int w = 0; w < words; w++) code_write(s, w, plan[s].code[w], 1'b0);
    $display("[%0d] code RAM loaded: %0d words in each of %0d slots", cycle, words, CHANNELS_PER_ENGINE);
  endtask

  task automatic run_test();
    case (test_name)
      "eng_bpsk_basic": test_bpsk_basic();
      "eng_epoch_edges": test_epoch_edges();
      "eng_one_and_two_channels": test_one_and_two();
      "eng_eight_channels": test_eight_channels();
      "eng_update_apply": test_update_apply();
      "eng_config_switch": test_config_switch();
      "eng_parity": test_parity();
      "eng_ctx_parity": test_ctx_parity();
      "eng_overrun": test_overrun();
      "eng_secondary": test_secondary();
      "eng_saturation": test_saturation();
      "eng_late_mailbox": test_late_mailbox();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  function automatic void end_test();
    case (test_name)
      "eng_bpsk_basic": end_bpsk_basic();
      "eng_epoch_edges": end_epoch_edges();
      "eng_one_and_two_channels": end_one_and_two();
      "eng_eight_channels": end_eight_channels();
      "eng_update_apply": end_update_apply();
      "eng_config_switch": end_config_switch();
      "eng_parity": end_parity();
      "eng_ctx_parity": end_ctx_parity();
      "eng_overrun": end_overrun();
      "eng_secondary": end_secondary();
      "eng_saturation": end_saturation();
      "eng_late_mailbox": end_late_mailbox();
      default: ;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "eng_bpsk_basic";
    if (!$value$plusargs("TAG0=%h", tag0)) tag0 = $urandom;
    if (!$value$plusargs("BLOCKS=%d", num_blocks)) num_blocks = 0;

    model = new(ENGINE_INDEX, VEVL_ENABLE != 0, SECONDARY_ENABLE != 0);
    sb = new(ENGINE_INDEX, tag0);
    sig = new();
    foreach (plan[s]) begin
      plan[s] = new(s);
      session[s] = '0;
      gen[s] = '0;
      model_samples[s] = 0;
    end

    // Defaults, changed by the tests
    if (num_blocks == 0) begin
      case (test_name)
        "eng_epoch_edges": num_blocks = 40;
        "eng_one_and_two_channels": num_blocks = 36;
        "eng_eight_channels": num_blocks = 30;
        "eng_update_apply": num_blocks = 40;
        "eng_config_switch": num_blocks = 60;
        "eng_parity": num_blocks = 36;
        "eng_ctx_parity": num_blocks = 32;
        "eng_overrun": num_blocks = 32;
        "eng_secondary": num_blocks = 36;
        "eng_saturation": num_blocks = 2256;
        "eng_late_mailbox": num_blocks = 36;
        default: num_blocks = 36;
      endcase
    end
    watchdog_limit = 20000 + longint'(num_blocks + 4) * BLOCK_CYCLES * 2;
    handovers = 0;
    fill_block = 0;
    fill_word = 0;
    pa_first = 1'b1;
    pa = 0;
    prev_running = 0;
    meas_on = 1'b0;
    meas_next = '0;
    meas_period = 0;
    upd_enable = 1'b1;
    rate_span = 3000;
    crate_span = 20000;
    step_pct = 0;
    jit_pct = 0;
    jit_sent = 0;
    upd_sent = 0;
    steps_sent = 0;
    stale_sent = 0;
    bp_enable = 1'b1;
    bp_low_pct = 10;
    bp_burst_max = 300;
    bp_burst_inv = 2500;
    bp_burst_left = 0;
    drain = 1'b0;
    parity_from = '0;
    checks_run = 0;
    held = 1'b0;
    if (test_name == "eng_eight_channels") begin
      bp_low_pct = 5;
      bp_burst_max = 150;
      bp_burst_inv = 4000;
    end

    $display("tb_engine: test %s, ENGINE_INDEX %0d, VEVL_ENABLE %0d, SECONDARY_ENABLE %0d, %0d blocks from tag %h",
             test_name, ENGINE_INDEX, VEVL_ENABLE, SECONDARY_ENABLE, num_blocks, tag0);

    // Reset and idle inputs
    rst_n = 1'b0;
    block_bus.wr_en = 1'b0;
    block_bus.wr_addr = '0;
    block_bus.wr_data = '0;
    block_bus.block_ready = 1'b0;
    block_bus.block_tag = tag0 - 1;
    block_bus.power_avg = '0;
    host_bus.code_req = 1'b0;
    host_bus.code_write = 1'b0;
    host_bus.code_addr = '0;
    host_bus.code_wdata = '0;
    host_bus.code_inject = 1'b0;
    host_bus.cmd_valid = 1'b0;
    host_bus.cmd = '0;
    upd_bus.valid = 1'b0;
    upd_bus.upd = '0;
    dump_bus.ready = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (test_name == "eng_saturation") prepare_saturation();
    load_code();
    fork
      update_driver();
    join_none
    fork
      run_blocks();
      run_test();
    join

    // Let the engine finish the last block with ready held high
    drain = 1'b1;
    repeat (2 * BLOCK_CYCLES) @(negedge clk);
    sb.final_check();
    end_test();

    $display("tb_engine: %0d records matched, %0d optional records skipped, %0d events, %0d updates, %0d test checks",
             sb.matched, sb.optional_dropped, sb.events_matched, upd_sent, checks_run);
    if (sb.matched == 0) tb_fail("no record was compared");
    if (sb.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", sb.errors);
    $finish;
  end

endmodule
