// Engine timing, update latency and same-slot ordering tests

// Slot budget of one block, from hand-over to the end of an engine's last slot
localparam longint unsigned SLOT_BUDGET_CYCLES = 4608;

// Real signal: name, code length, chip rate, secondary-code length and pilot
typedef struct {
  string       name;
  int unsigned code_len;
  real         chip_rate;
  int unsigned sec_len;
  bit          pilot;
} signal_kind_t;

// Every channel of a full-size build on real codes of 1 ms, integrations of 1 to 20 ms
class spt_test_throughput extends spt_test;
  int unsigned run_blocks;
  signal_kind_t kinds[6];
  int unsigned integ_ms[8];

  function new(spt_env env, string name, int unsigned run_blocks);
    super.new(env, name);
    this.run_blocks = run_blocks;
    max_cycles = longint'(run_blocks + 40) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
    kinds[0] = '{"GPS L1 C/A", 1023, 1.023e6, 0, 1'b0};
    kinds[1] = '{"BeiDou B1I", 2046, 2.046e6, 20, 1'b0};
    kinds[2] = '{"GPS L5-I", 10230, 10.23e6, 10, 1'b0};
    kinds[3] = '{"GPS L5-Q", 10230, 10.23e6, 20, 1'b1};
    kinds[4] = '{"Galileo E5a-I", 10230, 10.23e6, 20, 1'b0};
    kinds[5] = '{"Galileo E5a-Q", 10230, 10.23e6, 100, 1'b1};
    integ_ms = '{1, 20, 2, 10, 4, 5, 1, 20};
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned start_block, dump_block, meas_offset;
    longint unsigned worst;
    int unsigned checked, faults;
    int unsigned dumps_in[logic [31:0]];
    check(env.num_engines == 8, "throughput is measured with eight engines");
    reset_dut();
    env.axil.max_delay = 1;
    start_block = 2;
    dump_block = start_block + 3;
    meas_offset = 200;

    // Every channel dumps in one block; half of them on the measurement sample
    for (int c = 0; c < int'(env.num_engines * CHANNELS_PER_ENGINE); c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      signal_kind_t k;
      longint e;
      k = kinds[c % 6];
      scn = new();
      if (!scn.randomize() with {
            pilot == local::k.pilot;
            code_err_mchip == 0;
            doppler_err_hz inside {[-15:15]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(4300, 5000);
      ch = code_channel(c, scn, k.code_len, k.code_len, k.chip_rate, k.sec_len, integ_ms[c % 8], gains_wide(),
                        gains_track());
      e = longint'(dump_block) * BLOCK_SAMPLES + (c % 2 == 0 ? meas_offset : 8 + 61 * (c % 9));
      ch.place_boundary(e);
      if (c < 6 || c % 16 == 0)
        note($sformatf("channel %0d: %s, %0d ms, %0d Hz, %0.1f dB-Hz, first dump at %0d:%0d", c, k.name,
                       integ_ms[c % 8], scn.doppler_hz, real'(scn.cn0_cdb) / 100.0, e / BLOCK_SAMPLES,
                       e % BLOCK_SAMPLES));
      setup_channel(ch);
      start_channel(ch, start_block);
      chans.push_back(ch);
    end
    note($sformatf("%0d channels started at block %0d, every one dumps in block %0d", chans.size(), start_block,
                   dump_block));
    setup_meas(longint'(start_block + 1) * BLOCK_SAMPLES + meas_offset, BLOCK_SAMPLES);
    env.axil.max_delay = 3;
    env.start_intake();
    for (int b = 0; b < int'(run_blocks); b += 10) begin
      env.wait_blocks(10);
      note($sformatf("block %0d: worst block so far %0d cycles", env.model.fill_block(), env.timing.worst_all()));
    end
    env.drain();
    env.timing.close_block();

    // Dumps: every channel in the chosen block, and the blocks with most dumps
    foreach (chans[k]) begin
      bit found;
      found = 1'b0;
      for (int j = 0; j < env.sb.seen_dump_tags[chans[k].channel].size(); j++) begin
        logic [31:0] b;
        b = env.sb.seen_dump_tags[chans[k].channel][j][SAMPLE_TAG_W-1:OFFSET_W];
        if (b == dump_block) found = 1'b1;
        if (dumps_in.exists(b)) dumps_in[b]++;
        else dumps_in[b] = 1;
      end
      check(found, $sformatf("channel %0d: no dump in block %0d", chans[k].channel, dump_block));
    end
    foreach (dumps_in[b]) if (dumps_in[b] >= 8) note($sformatf("block %0d: %0d channels dump", b, dumps_in[b]));

    // Slot budget per engine
    worst = 0;
    for (int e = 0; e < int'(env.num_engines); e++) begin
      note($sformatf("engine %0d: %0d blocks timed, up to %0d slots, worst %0d cycles in block %0d (%0d slots)", e,
                     env.timing.blocks_timed[e], env.timing.busiest[e], env.timing.worst[e],
                     env.timing.worst_block[e], env.timing.worst_slots[e]));
      check(env.timing.worst[e] <= SLOT_BUDGET_CYCLES,
            $sformatf("engine %0d: last slot of block %0d ends %0d cycles after its hand-over, budget %0d", e,
                      env.timing.worst_block[e], env.timing.worst[e], SLOT_BUDGET_CYCLES));
      check(env.timing.blocks_timed[e] + 3 >= run_blocks,
            $sformatf("engine %0d: only %0d blocks timed", e, env.timing.blocks_timed[e]));
      check(env.timing.busiest[e] == CHANNELS_PER_ENGINE,
            $sformatf("engine %0d: at most %0d slots in a block", e, env.timing.busiest[e]));
      if (env.timing.worst[e] > worst) worst = env.timing.worst[e];
    end
    faults = env.timing.faults.size();
    foreach (env.timing.faults[k]) if (k < 8) check(0, env.timing.faults[k]);
    check(faults == 0, $sformatf("%0d blocks with a slot count unlike the running channels", faults));

    // Correlated samples: S minus the start sample, for every record
    checked = 0;
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      check(env.sb.seen_rec[c].size() + 4 >= run_blocks,
            $sformatf("channel %0d: %0d records", c, env.sb.seen_rec[c].size()));
      for (int j = 0; j < env.sb.seen_rec[c].size(); j++) begin
        meas_rec_t r;
        longint s;
        r = env.sb.seen_rec[c][j];
        s = sample_of(r.sample);
        check(r.corr_count == 32'(s - longint'(start_block) * BLOCK_SAMPLES),
              $sformatf("channel %0d record at %0d: ccount %0d, input samples since the start %0d", c, s,
                        r.corr_count, s - longint'(start_block) * BLOCK_SAMPLES));
        checked++;
      end
    end
    note($sformatf("%0d records: ccount equals the input samples since the start", checked));
    note($sformatf("worst block: %0d cycles from hand-over to the end of the last slot, budget %0d", worst,
                   SLOT_BUDGET_CYCLES));
  endtask
endclass

// Every channel dumps in the same block; updates apply at their named block
class spt_test_update_latency extends spt_test;
  int unsigned rounds;

  function new(spt_env env, string name, int unsigned rounds);
    super.new(env, name);
    this.rounds = rounds;
    max_cycles = longint'(15 * rounds + 30) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned start_block, dump_block, n;
    int unsigned worst_delay, delays, stale;
    reset_dut();
    env.axil.max_delay = 1;
    start_block = 2;
    dump_block = start_block + 3;

    // 1023 chips at 10.23 Mchip/s and two epochs: 7,680 samples, 15 blocks an integration
    n = env.num_engines * CHANNELS_PER_ENGINE;
    for (int c = 0; c < int'(n); c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      longint e;
      scn = new();
      if (!scn.randomize() with {
            code_err_mchip inside {[-30:30]};
            doppler_err_hz inside {[-20:20]};
            sec_len == 0;
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(5000, 5600);
      ch = code_channel(c, scn, 1023, 1023, CHIP_RATE_10, 0, 2, gains_wide(), gains_track());
      e = longint'(dump_block) * BLOCK_SAMPLES + 12 + (c * 491) % 480;
      ch.place_boundary(e);
      setup_channel(ch);
      start_channel(ch, start_block);
      chans.push_back(ch);
    end
    note($sformatf("%0d channels, every one dumps in block %0d and every 15 blocks after it", n, dump_block));
    setup_meas(longint'(dump_block) * BLOCK_SAMPLES + 300, 15 * BLOCK_SAMPLES);
    env.axil.max_delay = 3;
    env.start_intake();
    for (int r = 0; r < int'(rounds); r++) begin
      env.wait_blocks(15);
      note($sformatf("round %0d: %0d updates timed, worst margin %0d cycles", r, env.timing.updates_timed,
                     env.timing.min_margin));
    end
    env.wait_blocks(4);
    env.drain();

    // Every round: all channels dump in one block
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned in_block;
      in_block = 0;
      foreach (chans[k])
        for (int j = 0; j < env.sb.seen_dump_tags[chans[k].channel].size(); j++)
          if (env.sb.seen_dump_tags[chans[k].channel][j][SAMPLE_TAG_W-1:OFFSET_W] == dump_block + 15 * r)
            in_block++;
      check(in_block == n, $sformatf("block %0d: %0d of %0d channels dump", dump_block + 15 * r, in_block, n));
    end

    // Dump-to-apply delay, pairing each channel's dumps with its updates
    worst_delay = 0;
    delays = 0;
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      check(env.sb.seen_upds[c].size() == env.sb.seen_dump_tags[c].size(),
            $sformatf("channel %0d: %0d updates for %0d dumps", c, env.sb.seen_upds[c].size(),
                      env.sb.seen_dump_tags[c].size()));
      for (int j = 0; j < env.sb.seen_upds[c].size() && j < env.sb.seen_dump_tags[c].size(); j++) begin
        int d;
        d = int'(env.sb.seen_upds[c][j].apply_block - env.sb.seen_dump_tags[c][j][SAMPLE_TAG_W-1:OFFSET_W]);
        check(d >= 1 && d <= 2, $sformatf("channel %0d dump %0d: update applies %0d blocks after the dump", c, j, d));
        if (d > int'(worst_delay)) worst_delay = d;
        delays++;
      end
    end

    // Rates of every dump and marker: the latest update that applies by its block
    stale = 0;
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      for (int j = 0; j < env.sb.seen_recs[c].size(); j++) begin
        dump_rec_t rec;
        logic [31:0] code_rate;
        logic [31:0] carrier_rate;
        rec = env.sb.seen_recs[c][j];
        code_rate = chans[k].ho[3];
        carrier_rate = chans[k].ho[5];
        for (int u = 0; u < env.sb.seen_upds[c].size(); u++) begin
          if (!block_before(rec.sample[SAMPLE_TAG_W-1:OFFSET_W], env.sb.seen_upds[c][u].apply_block)) begin
            code_rate = env.sb.seen_upds[c][u].code_rate;
            carrier_rate = env.sb.seen_upds[c][u].carrier_rate;
          end
        end
        if (rec.code_rate != code_rate || rec.carrier_rate != carrier_rate) begin
          stale++;
          if (stale <= 4)
            check(0, $sformatf("channel %0d %s at %0d: rates %08h %08h, the update for its block gives %08h %08h", c,
                               rec.kind == REC_DUMP ? "dump" : "marker", sample_of(rec.sample), rec.code_rate,
                               rec.carrier_rate, code_rate, carrier_rate));
        end
      end
    end
    check(stale == 0, $sformatf("%0d records with rates of another update", stale));

    // Margin between each update and the hand-over of its apply block
    foreach (env.timing.faults[k]) check(0, env.timing.faults[k]);
    check(env.timing.updates_timed + env.timing.pending.size() == env.sb.n_updates &&
          env.timing.updates_timed >= n * (rounds - 1),
          $sformatf("%0d updates timed and %0d pending of %0d", env.timing.updates_timed, env.timing.pending.size(),
                    env.sb.n_updates));
    check(env.timing.min_margin > 0, $sformatf("update for block %0d on engine %0d slot %0d: margin %0d cycles",
                                               env.timing.min_margin_upd.apply_block,
                                               env.timing.min_margin_upd.engine, env.timing.min_margin_upd.slot,
                                               env.timing.min_margin));
    note($sformatf("%0d updates timed: worst margin %0d cycles before the hand-over of block %0d (engine %0d slot %0d)",
                   env.timing.updates_timed, env.timing.min_margin, env.timing.min_margin_upd.apply_block,
                   env.timing.min_margin_upd.engine, env.timing.min_margin_upd.slot));
    note($sformatf("%0d dumps: worst dump-to-apply delay %0d blocks, limit 2", delays, worst_delay));
  endtask
endclass

// Channels whose epoch is exactly 2,048 samples, so that dumps fall on known samples
class spt_test_exact extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
  endfunction

  // Pilot channel of 63 chips an epoch at exactly 2,048 samples an epoch, first dump at e
  function spt_chan exact_channel(int unsigned c, longint e, int unsigned epochs, loop_gains_t wide,
                                  loop_gains_t track);
    spt_chan_scn scn;
    spt_chan ch;
    scn = new();
    if (!scn.randomize() with {
          fast_code == 0;
          two_epochs == 0;
          sec_len == 0;
          pilot == 1;
          code_err_mchip == 0;
          doppler_err_hz == 0;
          phase_err_mcyc < 30;
        })
      $fatal(1, "scenario randomization failed");
    scn.cn0_cdb = $urandom_range(5600, 6200);
    ch = new(c);
    ch.integ_epochs = epochs;
    ch.build(scn, env.synth, env.secondary_enable, wide, track);
    ch.set_exact_rate(longint'(63) <<< 21, env.synth, wide, track);
    ch.place_boundary(e);
    return ch;
  endfunction

  // Status entry of a channel's dump at sample s
  function bit stat_at(int unsigned c, longint s, output stat_entry_t entry);
    for (int k = 0; k < env.model.stat_log[c].size(); k++) begin
      if (sample_of(env.model.stat_log[c][k].sample) == s) begin
        entry = env.model.stat_log[c][k];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

// Measurement samples on a dump and one sample behind a dump of the same channel
class spt_test_meas_on_dump extends spt_test_exact;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 60 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int lead[8];
    longint s0;
    int unsigned on_dump, behind, ahead, changed;
    reset_dut();
    env.model.keep_stat_log = 1'b1;

    // Dump sample minus measurement sample, per channel: 0 on it, -1 behind it, +1 ahead of it
    lead = '{0, -1, 1, 0, -1, 37, -200, 0};
    s0 = 4 * BLOCK_SAMPLES + 131;
    foreach (lead[k]) begin
      spt_chan ch;
      ch = exact_channel(k, s0 + lead[k], 1, gains_open(), gains_open());
      ch.cfg[CH_MODE / 4][1] = k % 3 != 1;
      setup_channel(ch);
      start_channel(ch, 2);
      chans.push_back(ch);
    end
    setup_meas(s0, 2048);
    env.start_intake();
    env.wait_blocks(44);
    env.drain();

    // Each record against the lock status before or after the dump next to it
    on_dump = 0;
    behind = 0;
    ahead = 0;
    changed = 0;
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      if (lead[k] < -1 || lead[k] > 1) continue;
      check(env.sb.seen_rec[c].size() >= 8, $sformatf("channel %0d: %0d records", c, env.sb.seen_rec[c].size()));
      for (int j = 0; j < env.sb.seen_rec[c].size(); j++) begin
        meas_rec_t r;
        stat_entry_t entry;
        lp_status_t want;
        longint s;
        r = env.sb.seen_rec[c][j];
        s = sample_of(r.sample);
        if (!stat_at(c, s + lead[k], entry)) begin
          check(0, $sformatf("channel %0d: no dump at %0d for the record at %0d", c, s + lead[k], s));
          continue;
        end
        want = lead[k] > 0 ? entry.previous : entry.current;
        check(r.cn0 == want.cn0 && r.flags[FLAG_CODE_LOCK] == want.code_lock &&
              r.flags[FLAG_CARRIER_LOCK] == want.carrier_lock,
              $sformatf("channel %0d record at %0d, dump at %0d: C/N0 %0d locks %b%b, want %0d %b%b (the status %s the dump)",
                        c, s, s + lead[k], r.cn0, r.flags[FLAG_CARRIER_LOCK], r.flags[FLAG_CODE_LOCK], want.cn0,
                        want.carrier_lock, want.code_lock, lead[k] > 0 ? "before" : "after"));
        if (entry.previous.cn0 != entry.current.cn0) changed++;
        if (lead[k] == 0) on_dump++;
        else if (lead[k] < 0) behind++;
        else ahead++;
      end
    end
    note($sformatf("%0d records on a dump, %0d one sample behind, %0d one ahead; %0d of these dumps changed C/N0",
                   on_dump, behind, ahead, changed));
    check(on_dump >= 16 && behind >= 16 && ahead >= 8, "too few records next to dumps");
    check(changed * 2 >= on_dump + behind + ahead, "the dumps next to the records rarely change C/N0");
  endtask
endclass

// COMMIT inside the slot of a dump: integration length and coefficients switch together
class spt_test_commit_in_slot extends spt_test_exact;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 150 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  // COMMIT issued at the context load of the channel's slot in block b
  task commit_in_slot(spt_chan ch, logic [31:0] b, output longint unsigned load_at, output longint unsigned bresp_at,
                      output longint unsigned done_at);
    wait_slot_load(ch.channel, b);
    env.axil.max_delay = 0;
    command(ch.channel, OP_COMMIT);
    bresp_at = env.cycle;
    env.axil.max_delay = 3;
    load_at = 0;
    done_at = 0;
    env.wait_cycles(700);
    foreach (env.timing.loads[k])
      if (env.timing.loads[k].channel == ch.channel && env.timing.loads[k].block == b) load_at = env.timing.loads[k].cycle;
    foreach (env.timing.dones[k])
      if (env.timing.dones[k].channel == ch.channel && env.timing.dones[k].cycle > load_at && done_at == 0)
        done_at = env.timing.dones[k].cycle;
  endtask

  // Dumps of a channel from block b on, with the cycles they left the engine
  function void dumps_from(int unsigned c, logic [31:0] b, output dump_rec_t recs[$], output longint unsigned at[$]);
    recs.delete();
    at.delete();
    for (int k = 0; k < env.sb.seen_recs[c].size(); k++) begin
      if (env.sb.seen_recs[c][k].kind == REC_DUMP &&
          !block_before(env.sb.seen_recs[c][k].sample[SAMPLE_TAG_W-1:OFFSET_W], b)) begin
        recs.push_back(env.sb.seen_recs[c][k]);
        at.push_back(env.sb.seen_cycles[c][k]);
      end
    end
  endfunction

  // Samples an integration of chips can span between dumps prior and last, from
  // every code rate in force in it. The epoch sample follows the carry of frac
  // past the epoch end, and frac starts it below one step of the rate, so with
  // rates between low and high the span n keeps chips / high - 1 < n < chips / low + 1.
  function void span_bounds(int unsigned c, dump_rec_t prior, dump_rec_t last, int unsigned chips,
                            output longint lo, output longint hi);
    longint first_sample, last_sample;
    real low, high, span;
    low = real'(prior.code_rate);
    high = low;
    if (real'(last.code_rate) < low) low = real'(last.code_rate);
    if (real'(last.code_rate) > high) high = real'(last.code_rate);
    first_sample = sample_of(prior.sample);
    last_sample = sample_of(last.sample);

    // Add the updates applied inside the integration
    for (int k = 0; k < env.sb.seen_upds[c].size(); k++) begin
      nco_upd_t u;
      longint at;
      u = env.sb.seen_upds[c][k];
      at = longint'(u.apply_block) * BLOCK_SAMPLES;
      if (at <= first_sample || at > last_sample) continue;
      check(u.code_step == 0, $sformatf("channel %0d: code step %0d inside an integration of a BPSK-R channel", c,
                                        u.code_step));
      if (real'(u.code_rate) < low) low = real'(u.code_rate);
      if (real'(u.code_rate) > high) high = real'(u.code_rate);
    end
    check(low > 0.0, $sformatf("channel %0d: code rate 0 between samples %0d and %0d", c, first_sample, last_sample));
    if (low <= 0.0) low = 1.0;
    span = real'(chips) * TWO_POW_32;
    lo = longint'($floor(span / high - 1.0)) + 1;
    hi = longint'($ceil(span / low + 1.0)) - 1;
  endfunction

  virtual task run();
    spt_chan chans[$];
    spt_chan target[2];
    int unsigned offset[2];
    logic [31:0] commit_block[2];
    logic [GEN_W-1:0] gen_before[2];
    logic [31:0] data;
    reset_dut();
    env.timing.keep_events = 1'b1;

    // Channel 5 dumps late in its blocks, channel 2 at their start; the rest run short codes
    offset = '{400, 12};
    for (int c = 0; c < int'(CHANNELS_PER_ENGINE); c++) begin
      spt_chan ch;
      if (c == 5 || c == 2) begin
        ch = exact_channel(c, 4 * BLOCK_SAMPLES + offset[c == 5 ? 0 : 1], 1, gains_wide(), gains_track());
        target[c == 5 ? 0 : 1] = ch;
      end else begin
        spt_chan_scn scn;
        scn = new();
        if (!scn.randomize() with { fast_code == c[0]; }) $fatal(1, "scenario randomization failed");
        ch = make_channel(c, scn, gains_wide(), gains_track());
      end
      setup_channel(ch);
      start_channel(ch, 2);
      chans.push_back(ch);
    end
    setup_meas(2 * BLOCK_SAMPLES + 250, 3 * BLOCK_SAMPLES + 17);
    env.start_intake();
    env.wait_blocks(20);

    // New integration length and coefficients, committed in the slot of a dump
    foreach (target[t]) begin
      spt_chan ch;
      longint unsigned load_at, bresp_at, done_at;
      dump_rec_t recs[$];
      longint unsigned at[$];
      ch = target[t];
      ch.set_integ(2, gains_wide(), gains_track());
      env.wr(chan_addr(ch.channel, CH_INTEG), ch.cfg[CH_INTEG / 4]);
      for (int w = CH_COEF_TRACK / 4; w < CH_COEF_WIDE / 4 + NUM_COEF; w++) env.wr(cfg_addr(ch.channel, w), ch.cfg[w]);
      env.rd(chan_addr(ch.channel, CH_COMMAND), data);
      gen_before[t] = data[11:8];

      // Next block holding a dump of this channel, at least two ahead
      commit_block[t] = env.model.fill_block() + 2;
      while ((commit_block[t] - 4) % 4 != 0) commit_block[t]++;
      commit_in_slot(ch, commit_block[t], load_at, bresp_at, done_at);
      note($sformatf("channel %0d: COMMIT answered %0d cycles after the load of its slot in block %0d, slot ends %0d cycles after the load",
                     ch.channel, bresp_at - load_at, commit_block[t], done_at - load_at));
      check(load_at != 0 && done_at != 0, "slot load or end not seen");
      check(bresp_at > load_at && bresp_at < done_at,
            $sformatf("channel %0d: COMMIT answered at %0d, outside the slot %0d to %0d", ch.channel, bresp_at,
                      load_at, done_at));
      env.wait_blocks(1);
      dumps_from(ch.channel, commit_block[t], recs, at);
      if (recs.size() > 0 && recs[0].sample[SAMPLE_TAG_W-1:OFFSET_W] == commit_block[t])
        note($sformatf("channel %0d: dump at %0d:%0d left the engine %0d cycles after the load, COMMIT answered %0d cycles after it",
                       ch.channel, commit_block[t], recs[0].sample[OFFSET_W-1:0], at[0] - load_at,
                       longint'(bresp_at) - longint'(at[0])));
      else check(0, $sformatf("channel %0d: no dump in block %0d", ch.channel, commit_block[t]));
    end

    // KAPPA and MON0 of channel 5 in the middle of an integration, four blocks from its dumps,
    // once the first commit has completed
    env.wait_blocks(10);
    begin
      spt_chan ch;
      logic [31:0] mid;
      ch = target[0];
      mid = commit_block[0] + 16;
      while (block_before(mid, env.model.fill_block() + 1)) mid += 8;
      while (env.model.fill_block() != mid) @(posedge env.vif.clk);
      env.wait_late_window();
      ch.cfg[CH_KAPPA / 4] = {8'd0, 8'd20, 8'd200, 8'd60};
      ch.cfg[CH_MON0 / 4][7:0] = 8'd40;
      env.wr(cfg_addr(ch.channel, CH_KAPPA / 4), ch.cfg[CH_KAPPA / 4]);
      env.wr(cfg_addr(ch.channel, CH_MON0 / 4), ch.cfg[CH_MON0 / 4]);
      command(ch.channel, OP_COMMIT);
      env.rd(chan_addr(ch.channel, CH_COMMAND), data);
      check(data[11:8] == gen_before[0] + 4'd2 && data[1],
            $sformatf("KAPPA and MON0 commit: status %08h, want generation %0d and busy", data, gen_before[0] + 4'd2));
      note($sformatf("channel %0d: KAPPA and MON0 committed in block %0d, generation %0d", ch.channel,
                     env.model.fill_block(), data[11:8]));
    end
    env.wait_blocks(24);
    env.drain();

    // Dumps after each commit: old length under the old generation, then the new length
    foreach (target[t]) begin
      spt_chan ch;
      dump_rec_t recs[$];
      longint unsigned at[$];
      dump_rec_t d[3];
      longint lo, hi;
      ch = target[t];
      dumps_from(ch.channel, commit_block[t], recs, at);
      check(recs.size() >= 3, $sformatf("channel %0d: %0d dumps from block %0d", ch.channel, recs.size(),
                                        commit_block[t]));
      for (int j = 0; j < 3; j++) d[j] = j < recs.size() ? recs[j] : '0;
      check(d[0].sample[SAMPLE_TAG_W-1:OFFSET_W] == commit_block[t],
            $sformatf("channel %0d: first dump from block %0d is at %0d", ch.channel, commit_block[t],
                      sample_of(d[0].sample)));
      check(d[0].gen == gen_before[t] && d[1].gen == gen_before[t] && d[2].gen == gen_before[t] + 4'd1,
            $sformatf("channel %0d: generations %0d %0d %0d after a commit from %0d", ch.channel, d[0].gen, d[1].gen,
                      d[2].gen, gen_before[t]));

      // One epoch under the old generation, then the new generation's two
      span_bounds(ch.channel, d[0], d[1], ch.epoch_len, lo, hi);
      check(d[1].nsamp >= lo && d[1].nsamp <= hi,
            $sformatf("channel %0d: integration after the commit slot has %0d samples, want %0d to %0d", ch.channel,
                      d[1].nsamp, lo, hi));
      note($sformatf("channel %0d: one epoch in %0d samples, bounds %0d to %0d from its code rates", ch.channel,
                     d[1].nsamp, lo, hi));
      span_bounds(ch.channel, d[1], d[2], ch.epoch_len * ch.integ_epochs, lo, hi);
      check(d[2].nsamp >= lo && d[2].nsamp <= hi,
            $sformatf("channel %0d: first integration of the new generation has %0d samples, want %0d to %0d",
                      ch.channel, d[2].nsamp, lo, hi));
      note($sformatf("channel %0d: %0d epochs in %0d samples, bounds %0d to %0d from its code rates", ch.channel,
                     ch.integ_epochs, d[2].nsamp, lo, hi));
      note($sformatf("channel %0d: dumps at %0d, %0d, %0d: generations %0d %0d %0d, %0d and %0d samples", ch.channel,
                     sample_of(d[0].sample), sample_of(d[1].sample), sample_of(d[2].sample), d[0].gen, d[1].gen,
                     d[2].gen, d[1].nsamp, d[2].nsamp));
    end

    // Records of a BPSK-R channel carry kappa 0
    for (int j = 0; j < env.sb.seen_rec[5].size(); j++)
      check(env.sb.seen_rec[5][j].flags[15:8] == 8'd0,
            $sformatf("channel 5 record %0d: kappa %0d on a BPSK-R channel", j, env.sb.seen_rec[5][j].flags[15:8]));
    env.rd(chan_addr(5, CH_COMMAND), data);
    check(!data[1], "COMMIT_BUSY still set at the end");
  endtask
endclass
