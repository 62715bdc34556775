// Test base class

class spt_test;
  spt_env env;
  string  name;
  longint unsigned max_cycles;

  function new(spt_env env, string name);
    this.env = env;
    this.name = name;
    max_cycles = 2_000_000;
  endfunction

  virtual task run();
  endtask

  function void check(bit ok, string msg);
    if (!ok) env.sb.fail({name, ": ", msg});
  endfunction

  function void note(string msg);
    $display("[cycle %0d] %s: %s", env.cycle, name, msg);
  endfunction

  task reset_dut(int unsigned cycles = 16);
    env.vif.rst_n <= 1'b0;
    env.wait_cycles(cycles);
    env.vif.rst_n <= 1'b1;
    env.wait_cycles(2);
  endtask

  // Configuration words and COMMIT of an idle channel
  task write_cfg(spt_chan ch);
    for (int w = 0; w < CFG_WORDS_ALL; w++) env.wr(cfg_addr(ch.channel, w), ch.cfg[w]);
  endtask

  task command(int unsigned channel, logic [1:0] op);
    env.wr(chan_addr(channel, CH_COMMAND), {30'd0, op});
  endtask

  task load_code(spt_chan ch);
    for (int j = 0; j < (ch.code_len + 31) / 32; j++) env.wr(code_addr(ch.channel, j), ch.sig.code_word(j));
    if (env.secondary_enable)
      for (int j = 0; j < (ch.sig.sec_len + 31) / 32; j++)
        env.wr(code_addr(ch.channel, SEC_BASE_WORD + j), ch.sig.sec_word(j));
  endtask

  task write_handover(spt_chan ch);
    for (int w = 0; w < 7; w++) env.wr(chan_addr(ch.channel, CH_HO_START + 4 * w), ch.ho[w]);
  endtask

  // Configure, commit and load a channel, and add its signal
  task setup_channel(spt_chan ch);
    write_cfg(ch);
    command(ch.channel, OP_COMMIT);
    load_code(ch);
    env.synth.add(ch.sig);
  endtask

  task start_channel(spt_chan ch, int unsigned block);
    ch.handover(block);
    write_handover(ch);
    command(ch.channel, OP_START);
  endtask

  task setup_meas(longint unsigned first, int unsigned period);
    env.wr(REG_MEAS_PERIOD, period);
    env.wr(REG_MEAS_FIRST_LO, first[31:0]);
    env.wr(REG_MEAS_FIRST_HI, first[63:32]);
    env.wr(REG_MEAS_CONTROL, 32'h1);
  endtask

  function spt_chan make_channel(int unsigned channel, spt_chan_scn scn, loop_gains_t wide,
                                 loop_gains_t track);
    spt_chan ch;
    ch = new(channel);
    ch.build(scn, env.synth, env.secondary_enable, wide, track);
    return ch;
  endfunction

  function string scn_str(spt_chan ch);
    return $sformatf("channel %0d BPSK-R(%0d) %s code %0d/%0d sec %0d doppler %0d Hz err %0d Hz code err %0.3f chip%s",
                     ch.channel, ch.scn.fast_code ? 10 : 1, ch.scn.pilot ? "pilot" : "data", ch.code_len,
                     ch.epoch_len, ch.sig.sec_len, ch.scn.doppler_hz, ch.scn.doppler_err_hz,
                     real'(ch.scn.code_err_mchip) / 1000.0,
                     ch.scn.mp_on ? $sformatf(" multipath %0.2f chip %0d%%", ch.sig.mp_delay, ch.scn.mp_amp_pct) : "");
  endfunction

  // Code error and lock over a channel's records
  function void report_track(spt_chan ch, int unsigned last_n, real limit, bit check_error);
    int unsigned n;
    real worst;
    n = env.sb.seen_rec[ch.channel].size();
    check(n >= last_n, $sformatf("channel %0d: %0d records, want at least %0d", ch.channel, n, last_n));
    if (n < last_n) return;
    worst = 0.0;
    for (int k = n - last_n; k < n; k++) begin
      meas_rec_t r;
      real e;
      r = env.sb.seen_rec[ch.channel][k];
      e = ch.code_error(r);
      if (e < 0) e = -e;
      if (e > worst) worst = e;
      check(r.flags[FLAG_CODE_LOCK] && r.flags[FLAG_CARRIER_LOCK],
            $sformatf("channel %0d record %0d: flags %04h, want code and carrier lock", ch.channel, k, r.flags));
    end
    note($sformatf("channel %0d: %0d records, worst code error of the last %0d: %0.4f chip, C/N0 %0.1f dB-Hz",
                   ch.channel, n, last_n, worst,
                   real'(env.sb.seen_rec[ch.channel][n-1].cn0) / 256.0));
    if (check_error)
      check(worst < limit, $sformatf("channel %0d: code error %0.4f chip, limit %0.3f", ch.channel, worst, limit));
  endfunction

  // STATUS and LOCK_STATUS of channels, compared with the model when settled
  task read_channel_state(int unsigned channels[$]);
    logic [31:0] data;
    foreach (channels[k]) begin
      env.rd(chan_addr(channels[k], CH_COMMAND), data);
      env.rd(chan_addr(channels[k], CH_LOCK_STATUS), data);
    end
  endtask

  // Register reads under traffic, kept clear of the late windows where tests
  // issue commands, so that no read races a command's copy
  bit stop_reads;

  task background_reads(int unsigned channels[$]);
    int unsigned globals[12];
    int unsigned chan_words[10];
    globals = '{REG_VERSION, REG_BUILD, REG_CONTROL, REG_SAMPLE_COUNT_LO, REG_SAMPLE_COUNT_HI, REG_FILL_BLOCK,
                REG_MEAS_PERIOD, REG_MEAS_CONTROL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CHAN_EVENT_LO, REG_REFUSAL};
    chan_words = '{CH_MODE, CH_CODE, CH_INTEG, CH_SPACING, CH_AID, CH_LOCK_STATUS, CH_HO_START, CH_HO_FRAC,
                   CH_HO_COUNTS, CH_COMMAND};
    while (!stop_reads) begin
      logic [31:0] data;
      int unsigned offset;
      env.wait_cycles($urandom_range(40, 400));
      offset = int'(env.model.sample_count % BLOCK_SAMPLES);
      if (offset < 20 || offset > 400 || stop_reads) continue;
      if ($urandom_range(0, 1) == 0)
        env.rd(20'(globals[$urandom_range(0, 11)]), data);
      else
        env.rd(chan_addr(channels[$urandom_range(0, channels.size() - 1)], chan_words[$urandom_range(0, 9)]), data);
    end
  endtask

  function longint sample_of(logic [SAMPLE_TAG_W-1:0] tag);
    return longint'(tag[SAMPLE_TAG_W-1:OFFSET_W]) * BLOCK_SAMPLES + longint'(tag[OFFSET_W-1:0]);
  endfunction

  // Channel with a code of any length and rate, from a scenario
  function spt_chan code_channel(int unsigned channel, spt_chan_scn scn, int unsigned epoch, int unsigned length,
                                 real chip_rate, int unsigned sec_len, int unsigned integ_epochs,
                                 loop_gains_t wide, loop_gains_t track);
    spt_chan ch;
    ch = new(channel);
    ch.integ_epochs = integ_epochs;
    ch.build_code(scn, env.synth, env.secondary_enable, wide, track, epoch, length, chip_rate, sec_len);
    return ch;
  endfunction

  // Wait for the context load of a channel's slot in a block
  task wait_slot_load(int unsigned channel, logic [31:0] block);
    int unsigned e;
    e = channel / CHANNELS_PER_ENGINE;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.slot_load[e] && env.vif.slot_channel[e] == channel && env.vif.slot_block[e] == block) break;
    end
  endtask

  // Position (from 1) of a channel's dump at sample e among the dumps of a session, 0 if none
  function int dump_index(int unsigned c, logic [SESSION_W-1:0] session, longint e);
    int index;
    index = 0;
    for (int k = 0; k < env.sb.seen_recs[c].size(); k++) begin
      dump_rec_t d;
      d = env.sb.seen_recs[c][k];
      if (d.kind != REC_DUMP || d.session != session) continue;
      index++;
      if (sample_of(d.sample) == e) return index;
    end
    return 0;
  endfunction

  // Lock time of a channel's records against its own dumps on the dump bus. A
  // nonzero lock time points back to the epoch sample of a dump of the record's
  // session, no earlier than its LOCK_ON-th. From record first_held on, where lock
  // holds, it grows by the samples between records. A BPSK-R record's lock flag is
  // the lock at S, so there the two agree (lock time 0 with the flag only for a
  // dump on S).
  function void check_lock_time(spt_chan ch, int first_held);
    int unsigned c, lock_on, pointed, grown;
    c = ch.channel;
    lock_on = ch.cfg[CH_MON0 / 4][23:16];
    pointed = 0;
    grown = 0;
    for (int k = 0; k < env.sb.seen_rec[c].size(); k++) begin
      meas_rec_t r, prior;
      longint s, e;
      int index;
      r = env.sb.seen_rec[c][k];
      s = sample_of(r.sample);
      if (ch.boc_m == 0)
        check(r.flags[FLAG_CODE_LOCK] == (r.lock_time != 0) ||
              (r.flags[FLAG_CODE_LOCK] && dump_index(c, r.session, s) > 0),
              $sformatf("channel %0d record at %0d: lock time %0d with code-lock flag %b", c, s, r.lock_time,
                        r.flags[FLAG_CODE_LOCK]));
      if (r.lock_time != 0) begin
        e = s - longint'(r.lock_time);
        index = dump_index(c, r.session, e);
        check(index >= int'(lock_on),
              $sformatf("channel %0d record at %0d: lock time %0d points to sample %0d, dump %0d of session %0d (LOCK_ON %0d)",
                        c, s, r.lock_time, e, index, r.session, lock_on));
        pointed++;
      end
      if (first_held < 0 || k <= first_held) continue;
      prior = env.sb.seen_rec[c][k - 1];

      // A sine-BOC record's flag covers its window, so lock may first be reported after S
      if (ch.boc_m != 0 && prior.lock_time == 0) continue;
      check(longint'(r.lock_time) - longint'(prior.lock_time) == s - sample_of(prior.sample),
            $sformatf("channel %0d: lock time %0d at %0d after %0d at %0d, while lock holds", c, r.lock_time, s,
                      prior.lock_time, sample_of(prior.sample)));
      grown++;
    end
    note($sformatf("channel %0d: %0d lock times point to a dump of their session, %0d grow by the record distance",
                   c, pointed, grown));
    check(first_held < 0 || grown > 0, $sformatf("channel %0d: no pair of records with lock held", c));
  endfunction

  // Code errors of every record, for the log
  function void trace_errors(spt_chan ch);
    string s;
    s = "";
    for (int k = 0; k < env.sb.seen_rec[ch.channel].size(); k++) begin
      meas_rec_t r;
      r = env.sb.seen_rec[ch.channel][k];
      s = {s, $sformatf(" %0.3f%s", ch.code_error(r), r.flags[FLAG_CARRIER_LOCK] ? "L" :
                                     (r.flags[FLAG_CODE_LOCK] ? "c" : ""))};
    end
    note($sformatf("channel %0d code errors:%s", ch.channel, s));
  endfunction
endclass
