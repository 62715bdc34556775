// Integration lowered before the start block

// Channels that START with ecount 2 of 3 epochs, then take a COMMIT of 1 or 2
// epochs before their start block, beside controls that keep 3
class spt_test_integ_lower extends spt_test_boc;
  // Dump spacing margin in samples, a little over two chips of code step
  localparam longint GAP_MARGIN = 40;
  localparam longint EPOCH_SAMPLES = 1100;
  localparam int unsigned START_BLOCK = 5;
  localparam int unsigned RUN_BLOCKS = 30;

  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = longint'(RUN_BLOCKS + 20) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  // First epoch sample of a handover, from its words alone. It is the sample
  // after the advance whose carry completes the epoch.
  function longint first_epoch_sample(spt_chan ch);
    longint n0, echip, frac, rate, to_go;
    n0 = longint'(ch.ho[0]) * BLOCK_SAMPLES;
    echip = longint'(ch.ho[1][29:16]);
    frac = longint'(ch.ho[2]);
    rate = longint'(ch.ho[3]);
    to_go = longint'(ch.epoch_len) - echip;
    return n0 + ((to_go <<< 32) - frac + rate - 1) / rate;
  endfunction

  virtual task run();
    spt_chan chans[$];
    bit boc_of[6];
    int unsigned integ_to[6];
    logic [31:0] status;
    logic [31:0] start;
    longint r, end_sample;
    reset_dut();
    env.synth.set_filter(0.0);
    note(env.synth.filter_str());

    // Sine-BOC(1,1) and BPSK-R at 63/1,100 chips a sample; the third of each keeps 3 epochs
    r = longint'(63.0 * TWO_POW_32 / real'(EPOCH_SAMPLES) + 0.5);
    boc_of = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    integ_to = '{1, 2, 3, 1, 2, 3};
    foreach (boc_of[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == 1;
            sec_len == 0;
            mp_on == 0;
            code_err_mchip inside {[-40:40]};
            doppler_err_hz inside {[-40:-20], [20:40]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = 5500;
      if (boc_of[k]) begin
        ch = boc_channel(k, scn, 1, 1, 63, 63, 0, 3, 0.1);
        limit_lag_one(ch);
        env.sb.truth[ch.channel] = ch;
      end else begin
        ch = code_channel(k, scn, 63, 63, CHIP_RATE_1, 0, 3, gains_wide(), gains_track());
      end
      ch.set_exact_rate(r, env.synth, gains_wide(), gains_track());
      note($sformatf("%s, INTEG_EPOCHS 3 then %0d", boc_str(ch), integ_to[k]));
      setup_channel(ch);
      chans.push_back(ch);
    end

    // Records every 1,100 samples from the start block on
    start = START_BLOCK;
    setup_meas(longint'(start) * BLOCK_SAMPLES + 300, int'(EPOCH_SAMPLES));
    env.start_intake();
    env.wait_blocks(start - 4);
    env.wait_offset(40);
    check(env.model.fill_block() == start - 4,
          $sformatf("block %0d filling, want %0d", env.model.fill_block(), start - 4));
    note($sformatf("block %0d filling: START for block %0d with ecount 2", env.model.fill_block(), start));

    // Start every channel at ecount 2 of 3
    foreach (chans[k]) begin
      chans[k].handover(start);
      chans[k].ho[6][7:0] = 8'd2;
      write_handover(chans[k]);
      command(chans[k].channel, OP_START);
      env.rd(chan_addr(chans[k].channel, CH_COMMAND), status);
      check(env.model.running[chans[k].channel] && status[0],
            $sformatf("channel %0d: START not accepted, status %08h", chans[k].channel, status));
    end

    // Lower the integration of all but the controls
    foreach (chans[k]) begin
      int unsigned c;
      if (integ_to[k] == 3) continue;
      c = chans[k].channel;
      chans[k].cfg[CH_INTEG / 4][7:0] = 8'(integ_to[k]);
      chans[k].integ_epochs = integ_to[k];
      env.wr(chan_addr(c, CH_INTEG), chans[k].cfg[CH_INTEG / 4]);
      command(c, OP_COMMIT);
      env.rd(chan_addr(c, CH_COMMAND), status);
      check(env.model.busy[c] && status[1] && status[11:8] == env.model.gen[c],
            $sformatf("channel %0d: COMMIT of INTEG_EPOCHS %0d not accepted, status %08h", c, integ_to[k], status));
    end
    check(block_before(env.model.fill_block(), start),
          $sformatf("commands ran into block %0d, the start block", env.model.fill_block()));
    note($sformatf("commands done in block %0d", env.model.fill_block()));

    // Run about 13 epochs from the start block
    env.wait_blocks(start + RUN_BLOCKS - env.model.fill_block());
    end_sample = longint'(env.model.blocks_handed) * BLOCK_SAMPLES;
    env.drain();
    read_channel_state('{0, 1, 2, 3, 4, 5});

    foreach (chans[k]) begin
      spt_chan ch;
      int unsigned c, n, moved, records, cn0_records;
      longint first_e, period, last, want_n;
      logic [31:0] lock;
      ch = chans[k];
      c = ch.channel;
      n = env.sb.seen_dump_tags[c].size();
      first_e = first_epoch_sample(ch);
      period = longint'(integ_to[k]) * EPOCH_SAMPLES;

      // First dump at the first epoch boundary, then every INTEG_EPOCHS epochs
      check(n > 0, $sformatf("channel %0d: no dump, first expected at %0d", c, first_e));
      if (n == 0) continue;
      check(sample_of(env.sb.seen_dump_tags[c][0]) == first_e,
            $sformatf("channel %0d: first dump at %0d, want the first epoch sample %0d", c,
                      sample_of(env.sb.seen_dump_tags[c][0]), first_e));
      for (int j = 1; j < int'(n); j++) begin
        longint gap;
        gap = sample_of(env.sb.seen_dump_tags[c][j]) - sample_of(env.sb.seen_dump_tags[c][j - 1]);
        check(gap >= period - GAP_MARGIN && gap <= period + GAP_MARGIN,
              $sformatf("channel %0d: dump %0d %0d samples after the last, want %0d +/- %0d", c, j, gap, period,
                        GAP_MARGIN));
      end
      last = sample_of(env.sb.seen_dump_tags[c][n - 1]);
      want_n = (end_sample - first_e) / (period + GAP_MARGIN) + 1;
      check(longint'(n) >= want_n,
            $sformatf("channel %0d: %0d dumps up to sample %0d, want at least %0d", c, n, end_sample, want_n));

      // Dumps of the running session, in the latest generation
      moved = 0;
      for (int j = 0; j < env.sb.seen_recs[c].size(); j++) begin
        dump_rec_t d;
        d = env.sb.seen_recs[c][j];
        if (d.kind != REC_DUMP) continue;
        check(d.session == env.model.session[c] && d.gen == env.model.gen[c],
              $sformatf("channel %0d dump at %s: session %0d gen %0d, want %0d and %0d", c,
                        env.sb.tag_str(d.sample), d.session, d.gen, env.model.session[c], env.model.gen[c]));
        if (d.code_rate != ch.ho[3] || d.carrier_rate != ch.ho[5]) moved++;
      end

      // Updates applied, and records with a C/N0 estimate and rates off the handover
      records = env.sb.seen_rec[c].size();
      cn0_records = 0;
      for (int j = 0; j < int'(records); j++) if (env.sb.seen_rec[c][j].cn0 != 0) cn0_records++;
      check(env.sb.seen_upds[c].size() > 0 && moved > 0,
            $sformatf("channel %0d: %0d updates, %0d dumps with rates off the handover", c,
                      env.sb.seen_upds[c].size(), moved));
      check(records > 0 && env.sb.seen_rec[c][records - 1].cn0 != 0 &&
            (env.sb.seen_rec[c][records - 1].code_rate != ch.ho[3] ||
             env.sb.seen_rec[c][records - 1].carrier_rate != ch.ho[5]),
            $sformatf("channel %0d: %0d records, the last without C/N0 or with the handover rates", c, records));

      // Channel running, COMMIT taken, C/N0 in LOCK_STATUS
      env.rd(chan_addr(c, CH_COMMAND), status);
      env.rd(chan_addr(c, CH_LOCK_STATUS), lock);
      check(status[0] && !status[1] && lock[31:16] != 0,
            $sformatf("channel %0d: status %08h, LOCK_STATUS %08h", c, status, lock));
      note($sformatf("channel %0d INTEG_EPOCHS %0d: %0d dumps from %0d (first epoch sample %0d) to %0d, %0d updates, %0d dumps with moved rates, %0d of %0d records with C/N0, LOCK_STATUS %08h",
                     c, integ_to[k], n, sample_of(env.sb.seen_dump_tags[c][0]), first_e, last,
                     env.sb.seen_upds[c].size(), moved, cn0_records, records, lock));
    end
    report_peak();
  endtask
endclass
