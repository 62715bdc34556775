// Sine-BOC tests

// Code step of a sweep's first offset, -1.5 chips
localparam logic signed [33:0] SWEEP_FIRST_STEP = -34'sd6442450944;

// Sine-BOC channels: builder, names and the checks they share
class spt_test_boc extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
  endfunction

  // Sine-BOC(m, n) channel at n x 1.023 Mchip/s; half spacing in chips
  function spt_chan boc_channel(int unsigned c, spt_chan_scn scn, int unsigned m, int unsigned n,
                                int unsigned epoch, int unsigned length, int unsigned sec_len,
                                int unsigned integ_epochs, real half_spacing);
    spt_chan ch;
    ch = code_channel(c, scn, epoch, length, real'(n) * CHIP_RATE_1, sec_len, integ_epochs, gains_wide(),
                      gains_track());
    ch.set_boc(m, n, half_spacing, gains_wide(), gains_track());
    return ch;
  endfunction

  // Lag-one autocorrelation of a channel's code in chips. With a secondary code
  // the wrap from the last chip to the first can take either sign, so the lower
  // or the higher of the two is returned, as asked.
  function int lag_one_corr(spt_chan ch, bit high = 1'b0);
    int inner, wrap;
    inner = 0;
    for (int k = 0; k + 1 < int'(ch.code_len); k++) inner += ch.sig.code[k] == ch.sig.code[k + 1] ? 1 : -1;
    wrap = ch.sig.code[ch.code_len - 1] == ch.sig.code[0] ? 1 : -1;
    if (ch.sig.sec_len > 0) wrap = high ? 1 : -1;
    return inner + wrap;
  endfunction

  // Flip chips of a short random code, lowest index first, until its lag-one
  // autocorrelation is at least -0.14 of its length, and for M above 2 at least
  // half the break-even value -1/(2M - 1), and at most +0.14 of its length. A
  // sidelobe at one chip is a scaled copy of the whole correlation, so the
  // energy test passes on it, and only the main peak's tail on VE or VL can
  // flag it: 1/M of the peak less (M - 1)/M of the sidelobe, which exceeds |P|
  // only above -1/(2M - 1) (-1/3 for M = 2, noiseless). The filter and the
  // loop's settling point take about a quarter of that, so a code at -21/63
  // (seed 44001) locked there unflagged. A large positive lag-one value widens
  // the peak instead and moves the PCF's zero crossings, so a sine-BOC(2,1)
  // code at +23/63 (seed 43010) held a side peak 0.27 chip off in the build
  // without VE and VL. Codes of 1,023 chips and more stay within +/-0.07.
  // Lags of two chips and more lie beyond the tail, and a sweep prefers the
  // main peak to them. The flips draw no random numbers, so the rest of the
  // test draws what it drew before.
  function void limit_lag_one(spt_chan ch);
    int floor_chips, ceiling_chips, drawn, flips;
    real ratio;
    ratio = 0.5 / real'(2 * ch.boc_m - 1);
    if (ratio > 0.14) ratio = 0.14;
    floor_chips = -int'($floor(ratio * real'(ch.code_len)));
    ceiling_chips = int'($floor(0.14 * real'(ch.code_len)));
    drawn = lag_one_corr(ch);
    flips = 0;
    while (lag_one_corr(ch) < floor_chips || lag_one_corr(ch, 1'b1) > ceiling_chips) begin
      int was, chip;
      bit raise;
      raise = lag_one_corr(ch) < floor_chips;
      was = lag_one_corr(ch, !raise);
      chip = -1;
      for (int k = 0; k < int'(ch.code_len) && chip < 0; k++) begin
        ch.sig.code[k] = !ch.sig.code[k];
        if (raise ? lag_one_corr(ch) > was : lag_one_corr(ch, 1'b1) < was) chip = k;
        ch.sig.code[k] = !ch.sig.code[k];
      end
      if (chip < 0) $fatal(1, "channel %0d: no chip flip moves the lag-one autocorrelation %0d", ch.channel, was);
      ch.sig.code[chip] = !ch.sig.code[chip];
      flips++;
    end
    note($sformatf("channel %0d: lag-one autocorrelation %0d/%0d, kept within %0d to %0d, %0d chips flipped to %0d to %0d/%0d",
                   ch.channel, drawn, ch.code_len, floor_chips, ceiling_chips, flips, lag_one_corr(ch),
                   lag_one_corr(ch, 1'b1), ch.code_len));
  endfunction

  function string boc_str(spt_chan ch);
    return $sformatf("channel %0d %s (M %0d) %s code %0d/%0d sec %0d, %0d epochs an integration (%0.0f samples), doppler %0d Hz err %0d Hz, code err %0.3f chip, %0.1f dB-Hz",
                     ch.channel, ch.signal_name, ch.boc_m, ch.scn.pilot ? "pilot" : "data", ch.code_len,
                     ch.epoch_len, ch.sig.sec_len, ch.integ_epochs, ch.integ_samples, ch.scn.doppler_hz,
                     ch.scn.doppler_err_hz, real'(ch.scn.code_err_mchip) / 1000.0 + ch.code_offset,
                     real'(ch.scn.cn0_cdb) / 100.0);
  endfunction

  // Measurement period longer than one integration, so that a record's window
  // dump comes before the next marker
  function int unsigned meas_period_for(spt_chan ch);
    return (int'(ch.integ_samples * 1.3) / BLOCK_SAMPLES + 1) * BLOCK_SAMPLES + 77;
  endfunction

  // Kappa of the records: PULL first, never down, rising by STEP or to TRACK, at TRACK at the end
  function void check_kappa(spt_chan ch, int unsigned last_n);
    int unsigned n, rises;
    logic [7:0] pull, rise, step;
    pull = ch.cfg[CH_KAPPA / 4][7:0];
    rise = ch.cfg[CH_KAPPA / 4][15:8];
    step = ch.cfg[CH_KAPPA / 4][23:16];
    n = env.sb.seen_rec[ch.channel].size();
    check(n > last_n, $sformatf("channel %0d: %0d records", ch.channel, n));
    if (n <= last_n) return;
    check(env.sb.seen_rec[ch.channel][0].flags[15:8] == pull,
          $sformatf("channel %0d: first record kappa %0d, want %0d", ch.channel,
                    env.sb.seen_rec[ch.channel][0].flags[15:8], pull));
    rises = 0;
    for (int k = 1; k < int'(n); k++) begin
      logic [7:0] was, now;
      was = env.sb.seen_rec[ch.channel][k - 1].flags[15:8];
      now = env.sb.seen_rec[ch.channel][k].flags[15:8];
      if (now != was) rises++;
      check(now == was || (now > was && (now - was) % step == 0 && now <= rise) || now == rise,
            $sformatf("channel %0d record %0d: kappa %0d after %0d (step %0d, track %0d)", ch.channel, k, now, was,
                      step, rise));
    end
    for (int k = int'(n - last_n); k < int'(n); k++)
      check(env.sb.seen_rec[ch.channel][k].flags[15:8] == rise,
            $sformatf("channel %0d record %0d: kappa %0d at the end, want %0d", ch.channel, k,
                      env.sb.seen_rec[ch.channel][k].flags[15:8], rise));
    note($sformatf("channel %0d: kappa from %0d to %0d over %0d changes in %0d records", ch.channel, pull, rise, rises,
                   n));
  endfunction

  // First record from which code and carrier lock hold to the end, -1 if none
  function int lock_held_from(spt_chan ch);
    int first;
    first = -1;
    for (int k = 0; k < env.sb.seen_rec[ch.channel].size(); k++) begin
      meas_rec_t r;
      r = env.sb.seen_rec[ch.channel][k];
      if (r.flags[FLAG_CODE_LOCK] && r.flags[FLAG_CARRIER_LOCK] && !r.flags[FLAG_SIDE_PEAK]) begin
        if (first < 0) first = k;
      end else begin
        first = -1;
      end
    end
    return first;
  endfunction

  // Sweeps started, from a channel's updates on the update bus: a step of -1.5
  // chips between steps of 0. A return or a restart of a failed sweep can also
  // step -1.5 chips, but in two updates in a row.
  function int unsigned sweeps_started(int unsigned c);
    int unsigned n, size;
    n = 0;
    size = env.sb.seen_upds[c].size();
    for (int k = 0; k < int'(size); k++) begin
      if (env.sb.seen_upds[c][k].code_step != SWEEP_FIRST_STEP) continue;
      if (k > 0 && env.sb.seen_upds[c][k - 1].code_step != 0) continue;
      if (k + 1 < int'(size) && env.sb.seen_upds[c][k + 1].code_step != 0) continue;
      n++;
    end
    return n;
  endfunction

  function int unsigned count_flag(int unsigned c, int unsigned flag);
    int unsigned n;
    n = 0;
    for (int k = 0; k < env.sb.seen_rec[c].size(); k++) if (env.sb.seen_rec[c][k].flags[flag]) n++;
    return n;
  endfunction

  function void report_peak();
    note($sformatf("main-peak invariant: %0d records checked, %0d off the main peak, %0d of them flagged side peak, %0d exceptions (%0d in recovery)",
                   env.sb.peak_checked, env.sb.peak_off, env.sb.peak_off_flagged, env.sb.peak_exceptions,
                   env.sb.peak_exceptions_recovery));
  endfunction

  // STATUS of a channel that recovery has given up on, with its event and the interrupt
  task expect_failed(int unsigned c);
    logic [31:0] status, events;
    env.rd(chan_addr(c, CH_COMMAND), status);
    check(!status[0] && status[7:4] == CAUSE_RECOVERY_FAILED,
          $sformatf("channel %0d: status %08h, want idle with cause RECOVERY_FAILED", c, status));
    env.rd(c < 32 ? REG_CHAN_EVENT_LO : REG_CHAN_EVENT_HI, events);
    check(events[c % 32], $sformatf("channel %0d: CHAN_EVENT clear after the recovery failed", c));
    note($sformatf("channel %0d: status %08h, CHAN_EVENT %08h", c, status, events));
  endtask
endclass

// Sine-BOC tracked end to end: a pilot channel without and a data channel with a secondary code
class spt_test_boc_track extends spt_test_boc;
  int unsigned m;
  int unsigned n;
  real         filter_hz;
  int unsigned epoch;
  int unsigned integ_epochs;
  real         half_spacing;
  int          code_err_max;
  int unsigned cn0_low;
  int unsigned run_blocks;

  function new(spt_env env, string name, int unsigned m, int unsigned n, real filter_hz, int unsigned epoch,
               int unsigned integ_epochs, real half_spacing, int code_err_max, int unsigned cn0_low,
               int unsigned run_blocks);
    super.new(env, name);
    this.m = m;
    this.n = n;
    this.filter_hz = filter_hz;
    this.epoch = epoch;
    this.integ_epochs = integ_epochs;
    this.half_spacing = half_spacing;
    this.code_err_max = code_err_max;
    this.cn0_low = cn0_low;
    this.run_blocks = run_blocks;
    max_cycles = longint'(run_blocks + 40) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned channels[2];
    channels = '{1, 6};
    if (env.num_engines > 1) channels[1] = CHANNELS_PER_ENGINE + 6;
    reset_dut();
    env.synth.set_filter(filter_hz);
    note($sformatf("%s, chosen for the signal", env.synth.filter_str()));

    // Pilot without and data with a secondary code
    foreach (channels[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k == 0);
            code_err_mchip inside {[-code_err_max:code_err_max]};
            doppler_err_hz inside {[-40:40]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(cn0_low, cn0_low + 200);
      ch = boc_channel(channels[k], scn, m, n, epoch, epoch, k == 0 ? 0 : 5, integ_epochs, half_spacing);
      note(boc_str(ch));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    stop_reads = 1'b0;
    fork
      background_reads('{channels[0], channels[1]});
    join_none
    env.wait_blocks(run_blocks);
    stop_reads = 1'b1;
    wait fork;
    env.drain();
    read_channel_state('{channels[0], channels[1]});

    // Loops settled on the main peak, kappa at its tracking value, lock held
    foreach (chans[k]) begin
      int first_held;
      trace_errors(chans[k]);
      report_track(chans[k], 6, 0.05, 1'b1);
      check_kappa(chans[k], 6);
      first_held = lock_held_from(chans[k]);
      check(first_held >= 0 && first_held <= int'(env.sb.seen_rec[chans[k].channel].size()) / 2,
            $sformatf("channel %0d: lock held from record %0d of %0d", chans[k].channel, first_held,
                      env.sb.seen_rec[chans[k].channel].size()));
      check_lock_time(chans[k], first_held);
      check(count_flag(chans[k].channel, FLAG_RECOVERY) == 0,
            $sformatf("channel %0d: %0d records in recovery", chans[k].channel,
                      count_flag(chans[k].channel, FLAG_RECOVERY)));
      check(env.sb.seen_rec[chans[k].channel].size() > 0 &&
            env.sb.seen_rec[chans[k].channel][0].flags[FLAG_PILOT] == chans[k].scn.pilot,
            $sformatf("channel %0d: pilot flag", chans[k].channel));
    end
    report_peak();
  endtask
endclass

// Handover exactly on a side peak at +Ts and -Ts: back to the main peak, or flagged
class spt_test_boc_side_peak extends spt_test_boc;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 880 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned m_of[3];
    int unsigned n_of[3];
    int unsigned epoch_of[3];
    reset_dut();
    env.synth.set_filter(8.0e6);
    note($sformatf("%s, wide enough for BOC(2,1)", env.synth.filter_str()));

    // BOC(1,1) at +Ts and -Ts, BOC(2,1) at +Ts
    m_of = '{1, 1, 2};
    n_of = '{1, 1, 1};
    epoch_of = '{63, 63, 63};
    foreach (m_of[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k != 1);
            code_err_mchip == 0;
            doppler_err_hz inside {[-20:20]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(6600, 6800);
      ch = boc_channel(2 * k + 1, scn, m_of[k], n_of[k], epoch_of[k], epoch_of[k], 0, 1,
                       m_of[k] == 1 ? 0.1 : 0.05);
      limit_lag_one(ch);
      ch.code_offset = (k == 1 ? -1.0 : 1.0) / real'(ch.boc_m);
      note(boc_str(ch));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[2]));
    env.start_intake();
    for (int b = 0; b < 800; b += 80) begin
      env.wait_blocks(79);
      env.wait_late_window();
      read_channel_state('{1, 3, 5});
      note($sformatf("block %0d: %0d records, %0d off the main peak, %0d flagged", env.model.fill_block(),
                     env.sb.n_records, env.sb.peak_off, env.sb.peak_off_flagged));
    end
    env.drain();

    // Each channel tracks the main peak at the end, or its records carry the side-peak flag
    foreach (chans[k]) begin
      int unsigned c, n, flagged, recovering;
      meas_rec_t last;
      real error;
      c = chans[k].channel;
      trace_errors(chans[k]);
      n = env.sb.seen_rec[c].size();
      check(n >= 10, $sformatf("channel %0d: %0d records", c, n));
      if (n < 10) continue;
      last = env.sb.seen_rec[c][n - 1];
      error = chans[k].code_error(last);
      flagged = count_flag(c, FLAG_SIDE_PEAK);
      recovering = count_flag(c, FLAG_RECOVERY);
      check(flagged > 0, $sformatf("channel %0d: no record flags the side peak", c));
      if (error < 0.05 && error > -0.05) begin
        report_track(chans[k], 4, 0.05, 1'b1);
        note($sformatf("channel %0d: back on the main peak, %0d sweeps, %0d records flagged side peak, %0d in recovery",
                       c, sweeps_started(c), flagged, recovering));
      end else begin
        check(last.flags[FLAG_SIDE_PEAK] && !last.flags[FLAG_CODE_LOCK],
              $sformatf("channel %0d: last record at %0.3f chip with flags %04h, neither main peak nor flagged", c,
                        error, last.flags));
        note($sformatf("channel %0d: still off the main peak (%0.3f chip), flagged", c, error));
      end
    end
    report_peak();
    check(env.sb.peak_off > 0, "no record off the main peak");
  endtask
endclass

// Handover errors beyond 0.9 chip, and a channel with no signal at all
class spt_test_boc_far_handover extends spt_test_boc;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 780 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    spt_chan empty;
    real offset_chips[2];
    logic [31:0] data;
    reset_dut();
    note(env.synth.filter_str());
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_CHANNEL);

    // Two channels far off, found by the sweep that starts after WAIT (40 dumps)
    for (int k = 0; k < 2; k++) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k == 0);
            code_err_mchip == 0;
            doppler_err_hz inside {[-20:20]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(6500, 6700);
      ch = boc_channel(2 + 3 * k, scn, 1, 1, 63, 63, k == 0 ? 0 : 3, 1, 0.1);
      limit_lag_one(ch);
      ch.code_offset = k == 0 ? 1.2 : -0.95;
      offset_chips[k] = ch.code_offset;
      note(boc_str(ch));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end

    // No signal, so every sweep fails; WAIT 12 and MAX_FAIL 2
    begin
      spt_chan_scn scn;
      scn = new();
      if (!scn.randomize() with { pilot == 1; code_err_mchip == 0; }) $fatal(1, "scenario randomization failed");

      // Keep every sweep failing. At the signals' Doppler the cross-correlation of
      // 63-chip codes at 65 dB-Hz can pass SIG_THR, so the carrier is moved 400 kHz
      // away (about 38 dB off it). Noise alone passes SIG_THR 3.0 after a dwell of
      // two dumps at about one offset in 36, so one sweep in three would end on
      // noise, and a success followed by a failure idles the channel only after the
      // run. SIG_THR 8.0 leaves about one offset in 30,000.
      scn.doppler_hz = 400000;
      empty = boc_channel(4, scn, 1, 1, 63, 63, 0, 1, 0.1);
      empty.cfg[CH_MON0 / 4][7:0] = 8'd128;
      empty.cfg[W_REC1][7:0] = 8'd12;
      empty.cfg[W_REC0][31:28] = 4'd2;
      note({boc_str(empty), ", no signal"});
      write_cfg(empty);
      command(empty.channel, OP_COMMIT);
      load_code(empty);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    start_channel(empty, 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    for (int b = 0; b < 720; b += 80) begin
      env.wait_blocks(79);
      env.wait_late_window();
      env.rd(chan_addr(empty.channel, CH_COMMAND), data);
      read_channel_state('{2, 5});
      note($sformatf("block %0d: no-signal channel status %08h, %0d sweeps started; %0d and %0d sweeps on the others",
                     env.model.fill_block(), data, sweeps_started(empty.channel), sweeps_started(2),
                     sweeps_started(5)));
    end
    env.drain();

    // The far channels found the main peak after a sweep
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      trace_errors(chans[k]);
      report_track(chans[k], 6, 0.05, 1'b1);
      check(sweeps_started(c) >= 1, $sformatf("channel %0d: no sweep on the update bus", c));
      check(count_flag(c, FLAG_RECOVERY) > 0, $sformatf("channel %0d: no record in recovery", c));
      check_lock_time(chans[k], lock_held_from(chans[k]));
      note($sformatf("channel %0d: handover %0.2f chip off, %0d sweeps, on the main peak at the end", c, offset_chips[k],
                     sweeps_started(c)));
    end

    // The empty channel went idle, with its event and the interrupt
    expect_failed(empty.channel);
    check(sweeps_started(empty.channel) >= 1, "no sweep of the no-signal channel");
    env.rd(REG_IRQ_STATUS, data);
    check(data[IRQ_CHANNEL], $sformatf("IRQ_STATUS %02h without CHANNEL", data[4:0]));
    check(env.vif.irq === 1'b1, "irq low with CHANNEL pending and enabled");
    env.check_irq("after the recovery failed");
    env.wr(REG_CHAN_EVENT_LO, 32'h1 << empty.channel);
    env.check_irq("after clearing the event");
    report_peak();
  endtask
endclass

// Recoveries that never end in a held lock, until the channel is idled
class spt_test_boc_repeat_recovery extends spt_test_boc;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 700 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    string why[2];
    logic [31:0] data;
    reset_dut();
    note(env.synth.filter_str());
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_CHANNEL);

    // On the main peak with a monitor that never reports lock: the energy test
    // never passes on one channel, and every dump is side-high on the other
    why = '{"ENERGY_THR 15.9", "WD_THR 0"};
    foreach (why[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k == 0);
            code_err_mchip inside {[-50:50]};
            doppler_err_hz inside {[-20:20]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(6500, 6700);
      ch = boc_channel(3 + 4 * k, scn, 1, 1, 63, 63, k == 0 ? 4 : 0, 1, 0.1);
      if (k == 0) ch.cfg[W_MON2][7:0] = 8'd255;
      else ch.cfg[W_MON2][15:8] = 8'd0;
      ch.cfg[W_REC1][7:0] = 8'd10;
      ch.cfg[W_REC0][31:28] = 4'd2;
      note({boc_str(ch), ", ", why[k]});
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    for (int b = 0; b < 640; b += 80) begin
      env.wait_blocks(79);
      env.wait_late_window();
      read_channel_state('{3, 7});
      note($sformatf("block %0d: sweeps started %0d and %0d", env.model.fill_block(), sweeps_started(3),
                     sweeps_started(7)));
    end
    env.drain();

    // MAX_FAIL recoveries without a held lock, then idle with the interrupt
    foreach (chans[k]) begin
      int unsigned c;
      c = chans[k].channel;
      expect_failed(c);
      check(sweeps_started(c) == 2, $sformatf("channel %0d: %0d sweeps started, want MAX_FAIL = 2", c,
                                              sweeps_started(c)));
      check(count_flag(c, FLAG_CODE_LOCK) == 0, $sformatf("channel %0d: %0d records report code lock", c,
                                                          count_flag(c, FLAG_CODE_LOCK)));
      check(count_flag(c, FLAG_RECOVERY) > 0, $sformatf("channel %0d: no record in recovery", c));
      note($sformatf("channel %0d (%s): %0d sweeps, %0d records, %0d in recovery, %0d flagged side peak", c, why[k],
                     sweeps_started(c), env.sb.seen_rec[c].size(), count_flag(c, FLAG_RECOVERY),
                     count_flag(c, FLAG_SIDE_PEAK)));
    end
    env.rd(REG_IRQ_STATUS, data);
    check(data[IRQ_CHANNEL], $sformatf("IRQ_STATUS %02h without CHANNEL", data[4:0]));
    check(env.vif.irq === 1'b1, "irq low with CHANNEL pending and enabled");
    env.check_irq("after both recoveries failed");
    report_peak();
  endtask
endclass

// A full-scale jammer coherent with the replica over integrations past the saturation bound
class spt_test_jammer extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 2460 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    longint acc_max, acc_min;
    spt_chan ch[3];
    spt_sig jam;
    int unsigned epochs[3];
    logic [31:0] phase[3];
    longint r, n0, first_s, period;
    longint per_sample_re[3];
    longint per_sample_im[3];
    acc_max = (longint'(1) <<< (ACC_W - 1)) - 1;
    acc_min = -(longint'(1) <<< (ACC_W - 1));
    reset_dut();
    env.synth.set_filter(0.0);
    note(env.synth.filter_str());

    // 1023 chips in exactly 8,192 samples; 150 epochs (1,228,800 samples, 32 ms) on
    // channels 0 and 1, 93 epochs (761,856 samples, 19.8 ms) on channel 2
    r = longint'(1023) <<< 19;
    n0 = 2 * BLOCK_SAMPLES;
    epochs = '{150, 150, 93};

    // Carrier index 1 (cos 5, sin 3) against I = Q = +-15: +120 and +30 a sample;
    // index 9 gives -120 and -30
    phase = '{32'h1800_0000, 32'h9800_0000, 32'h1800_0000};
    per_sample_re = '{120, -120, 120};
    per_sample_im = '{30, -30, 30};
    foreach (ch[k]) begin
      spt_chan_scn scn;
      scn = new();
      if (!scn.randomize() with { pilot == 1; sec_len == 0; doppler_hz == 0; code_err_mchip == 0; })
        $fatal(1, "scenario randomization failed");
      ch[k] = code_channel(k, scn, 1023, 1023, CHIP_RATE_1, 0, epochs[k], gains_open(), gains_open());
      if (k > 0) ch[k].sig.code = ch[0].sig.code;
      ch[k].set_exact_rate(r, env.synth, gains_open(), gains_open());
      ch[k].set_handover(2, 0, 0, r, longint'(phase[k]), 0.0, 0, 0);
      write_cfg(ch[k]);
      command(ch[k].channel, OP_COMMIT);
      load_code(ch[k]);
      note($sformatf("channel %0d: open loops, %0d epochs of 8192 samples an integration, carrier index %0d",
                     k, epochs[k], phase[k][31:28]));
    end

    // The jammer: the same code at 45 degrees, far above the noise, so that every sample clips
    jam = ch[0].sig;
    jam.amplitude = 2000.0;
    jam.carrier_phase0 = 0.125;
    jam.data_on = 1'b0;
    jam.code_phase0 = 1023.0 * 1000.0 - real'(r) / TWO_POW_32 * real'(n0) + 1.0e-6;
    env.synth.add(jam);
    foreach (ch[k]) begin
      write_handover(ch[k]);
      command(ch[k].channel, OP_START);
    end

    // Records before, between and after the dumps
    first_s = n0 + 300;
    period = 800 * BLOCK_SAMPLES;
    setup_meas(first_s, int'(period));
    env.start_intake();
    for (int b = 0; b < 2404; b += 400) begin
      env.wait_blocks(b + 400 > 2404 ? 2404 - b : 400);
      note($sformatf("block %0d: %0d samples, %0d clipped parts", env.model.fill_block(), env.synth.next_n,
                     env.synth.clips));
    end
    env.drain();
    check(env.synth.clips == 2 * env.synth.next_n,
          $sformatf("%0d clipped parts in %0d samples: the input is not at full scale", env.synth.clips,
                    env.synth.next_n));

    // Each channel's one full integration: clamp where the growth passes the bound
    foreach (ch[k]) begin
      dump_rec_t d;
      longint n, want_re, want_im;
      logic [NUM_CORR-1:0] want_sat;
      int found;
      found = -1;
      for (int j = 0; j < env.sb.seen_recs[k].size(); j++) if (env.sb.seen_recs[k][j].kind == REC_DUMP) found = j;
      check(env.sb.seen_dump_tags[k].size() == 1, $sformatf("channel %0d: %0d dumps, want 1", k,
                                                            env.sb.seen_dump_tags[k].size()));
      if (found < 0) continue;
      d = env.sb.seen_recs[k][found];
      n = longint'(epochs[k]) * 8192;
      want_re = per_sample_re[k] * n;
      if (want_re > acc_max) want_re = acc_max;
      if (want_re < acc_min) want_re = acc_min;
      want_im = per_sample_im[k] * n;
      want_sat = (want_re == acc_max || want_re == acc_min) ? (NUM_CORR'(1) << CORR_P) : '0;
      check(sample_of(d.sample) == n0 + n, $sformatf("channel %0d: dump at %0d, want %0d", k, sample_of(d.sample),
                                                     n0 + n));
      check(longint'(d.nsamp) == n, $sformatf("channel %0d: nsamp %0d, want %0d", k, d.nsamp, n));
      check(longint'(d.acc[CORR_P].re) == want_re && longint'(d.acc[CORR_P].im) == want_im,
            $sformatf("channel %0d: P (%0d, %0d), want (%0d, %0d)", k, d.acc[CORR_P].re, d.acc[CORR_P].im, want_re,
                      want_im));
      check(d.sat == want_sat, $sformatf("channel %0d: saturation flags %b, want %b", k, d.sat, want_sat));
      for (int j = 0; j < NUM_CORR; j++)
        if (j != CORR_P)
          check(!d.sat[j] && d.acc[j].re > acc_min && d.acc[j].re < acc_max,
                $sformatf("channel %0d: accumulator %0d at %0d (flag %b)", k, j, d.acc[j].re, d.sat[j]));
      note($sformatf("channel %0d: %0d samples, P (%0d, %0d), E1 %0d, L1 %0d, flags %b", k, d.nsamp,
                     d.acc[CORR_P].re, d.acc[CORR_P].im, d.acc[CORR_E1].re, d.acc[CORR_L1].re, d.sat));
    end

    // Saturation flag on the first record after a saturated dump only
    foreach (ch[k]) begin
      int unsigned flagged;
      flagged = 0;
      check(env.sb.seen_rec[k].size() == 4, $sformatf("channel %0d: %0d records, want 4", k,
                                                      env.sb.seen_rec[k].size()));
      for (int j = 0; j < env.sb.seen_rec[k].size(); j++) begin
        meas_rec_t rec;
        bit want;
        rec = env.sb.seen_rec[k][j];
        want = k < 2 && sample_of(rec.sample) == first_s + 3 * period;
        if (rec.flags[FLAG_SATURATION]) flagged++;
        check(rec.flags[FLAG_SATURATION] == want, $sformatf("channel %0d record at %0d: saturation flag %b, want %b",
                                                            k, sample_of(rec.sample), rec.flags[FLAG_SATURATION],
                                                            want));
      end
      note($sformatf("channel %0d: %0d of %0d records flag saturation", k, flagged, env.sb.seen_rec[k].size()));
    end
  endtask
endclass

// Parity error in the code RAM of one running channel in mid-integration, 64 channels
class spt_test_parity_midint extends spt_test_boc;
  int unsigned victim_channel;

  function new(spt_env env, string name);
    super.new(env, name);
    victim_channel = 37;
    // The word may first be needed up to a code period (75 blocks) after block 14,
    // and the run goes on 12 blocks past that
    max_cycles = 120 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    spt_chan victim;
    longint first_s, period, now_n, first_use, window_from, chip_samples;
    int word;
    logic [31:0] data, events_lo, events_hi;
    check(env.num_engines == 8, "the parity test runs with eight engines");
    reset_dut();
    note("state RAM: no host access sets a wrong parity there (PARITY_INJECT covers code-RAM and channel-word writes), so that half is skipped");
    env.axil.max_delay = 1;

    // BPSK-R(1), BPSK-R(10) and BOC(1,1) channels; the victim has a 1 ms code of 1023 chips
    for (int c = 0; c < int'(env.num_engines * CHANNELS_PER_ENGINE); c++) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (c == int'(victim_channel)) begin
        if (!scn.randomize() with { pilot == 1; sec_len == 0; code_err_mchip == 0; doppler_err_hz == 0; })
          $fatal(1, "scenario randomization failed");
        scn.cn0_cdb = 6000;
        ch = code_channel(c, scn, 1023, 1023, CHIP_RATE_1, 0, 1, gains_wide(), gains_track());
        victim = ch;
      end else if (c % 4 == 1) begin
        if (!scn.randomize() with { code_err_mchip inside {[-100:100]}; }) $fatal(1, "scenario randomization failed");
        ch = boc_channel(c, scn, 1, 1, 63, 63, c % 8 == 1 ? 3 : 0, 1, 0.1);
      end else begin
        if (!scn.randomize() with { fast_code == (c % 3 == 2); two_epochs == 0; }) $fatal(1, "scenario randomization failed");
        ch = make_channel(c, scn, gains_wide(), gains_track());
      end
      setup_channel(ch);
      start_channel(ch, 3);
      chans.push_back(ch);
    end
    note($sformatf("%0d channels started; victim %s", chans.size(), scn_str(victim)));
    first_s = 3 * BLOCK_SAMPLES + 100;
    period = 10 * BLOCK_SAMPLES;
    setup_meas(first_s, int'(period));
    env.axil.max_delay = 3;
    env.start_intake();
    env.wait_blocks(14);
    env.wait_late_window();

    // A word first needed at least three blocks ahead, whose read-ahead stretch
    // (64 chips and a block) holds no dump or marker of the victim
    now_n = longint'(env.model.sample_count);
    chip_samples = longint'(1.0 / victim.chips_per_sample) + 1;
    word = -1;
    first_use = 0;
    window_from = 0;
    for (int j = 2; j < 31 && word < 0; j++) begin
      longint e, k, use_at, from;
      bit clear;
      use_at = chip_sample(victim, now_n, 32.0 * real'(j) - 1.0);
      from = use_at - 66 * chip_samples - BLOCK_SAMPLES;
      clear = from >= now_n + 3 * BLOCK_SAMPLES;
      e = victim.next_boundary(from - BLOCK_SAMPLES);
      if (e <= use_at + BLOCK_SAMPLES) clear = 1'b0;
      k = (from - first_s + period - 1) / period;
      if (first_s + k * period <= use_at + BLOCK_SAMPLES) clear = 1'b0;
      if (clear) begin
        word = j;
        first_use = use_at;
        window_from = from;
      end
    end
    check(word >= 0, "no code word of the victim fits between its dumps and markers");
    if (word < 0) return;
    note($sformatf("victim channel %0d: word %0d rewritten with bad parity at sample %0d, first needed near sample %0d (block %0d), inside the integration from %0d to %0d",
                   victim_channel, word, now_n, first_use, first_use / BLOCK_SAMPLES,
                   victim.next_boundary(first_use - longint'(victim.integ_samples)), victim.next_boundary(first_use)));
    env.wr(REG_CONTROL, 32'h3);
    env.wr(code_addr(victim_channel, word), victim.sig.code_word(word));
    env.wr(REG_CONTROL, 32'h1);
    env.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_PARITY);

    // Run on well past the stop
    while (longint'(env.model.sample_count) < first_use + 12 * BLOCK_SAMPLES) @(posedge env.vif.clk);
    env.wait_late_window();
    env.drain();

    // Only the victim stopped, with cause PARITY; the others ran on
    for (int c = 0; c < int'(env.num_engines * CHANNELS_PER_ENGINE); c++) begin
      int unsigned later;
      env.rd(chan_addr(c, CH_COMMAND), data);
      if (c == int'(victim_channel)) begin
        check(!data[0] && data[7:4] == CAUSE_PARITY, $sformatf("victim channel %0d: status %08h", c, data));
        continue;
      end
      check(data[0], $sformatf("channel %0d: status %08h, not running", c, data));
      later = 0;
      for (int k = 0; k < env.sb.seen_rec[c].size(); k++)
        if (sample_of(env.sb.seen_rec[c][k].sample) > first_use) later++;
      check(later >= 1, $sformatf("channel %0d: no record after the victim stopped", c));
    end
    for (int k = 0; k < env.sb.seen_rec[victim_channel].size(); k++)
      check(sample_of(env.sb.seen_rec[victim_channel][k].sample) < window_from,
            $sformatf("victim record at %0d, in or after the stretch from %0d",
                      sample_of(env.sb.seen_rec[victim_channel][k].sample), window_from));
    env.rd(REG_CHAN_EVENT_LO, events_lo);
    env.rd(REG_CHAN_EVENT_HI, events_hi);
    check({events_hi, events_lo} == 64'd1 << victim_channel,
          $sformatf("CHAN_EVENT %08h_%08h, want the victim's bit alone", events_hi, events_lo));
    env.rd(REG_IRQ_STATUS, data);
    check(data[IRQ_PARITY], $sformatf("IRQ_STATUS %02h without PARITY", data[4:0]));
    env.check_irq("after the parity stop");
    foreach (env.model.eng[e])
      foreach (env.model.eng[e].parity_notes[k])
        note($sformatf("model: engine %0d slot %0d stops at %0d:%0d (read-ahead up to %0d samples)", e,
                       env.model.eng[e].parity_notes[k].slot,
                       env.model.eng[e].parity_notes[k].first_use[SAMPLE_TAG_W-1:OFFSET_W],
                       env.model.eng[e].parity_notes[k].first_use[OFFSET_W-1:0],
                       env.model.eng[e].parity_notes[k].lead));
    note($sformatf("%0d stream records, %0d dump-bus records: the other %0d channels bit-exact", env.sb.n_records,
                   env.sb.n_dumps, chans.size() - 1));
  endtask

  // First sample from n on at which the truth reaches chip position p of the code
  function longint chip_sample(spt_chan ch, longint n, real p);
    real start, target;
    longint lo, hi;
    start = ch.sig.code_phase(real'(n));
    target = real'(ch.code_len) * $floor(start / real'(ch.code_len)) + p;
    if (target <= start) target += real'(ch.code_len);
    lo = n;
    hi = n + longint'(real'(ch.code_len) / ch.chips_per_sample * 1.1);
    while (hi - lo > 1) begin
      longint mid;
      mid = (lo + hi) / 2;
      if (ch.sig.code_phase(real'(mid)) >= target) hi = mid;
      else lo = mid;
    end
    return hi;
  endfunction
endclass

// Epochs on the first and last sample of blocks and slots, every channel of an engine dumping in one block
class spt_test_epoch_edges_boc extends spt_test_boc;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 60 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  // Handover at the first sample n0 of block start whose first epoch sample is first_e,
  // at exactly 2,048 samples an epoch; the truth follows the handover
  function void place(spt_chan ch, int unsigned start, longint first_e, longint r, int doppler_hz);
    longint n0, remaining, to_go, frac, two32;
    real p0;
    two32 = longint'(1) <<< 32;
    n0 = longint'(start) * BLOCK_SAMPLES;
    remaining = (first_e - n0) * r;
    if (first_e - n0 != 2048) remaining -= r / 2;
    to_go = (remaining + two32 - 1) / two32;
    frac = to_go * two32 - remaining;
    ch.start_block = start;
    ch.set_handover(start, longint'(ch.epoch_len) - to_go, frac, r, 0, real'(doppler_hz) / SAMPLE_RATE, 0);
    p0 = real'(longint'(ch.epoch_len) - to_go) + real'(frac) / TWO_POW_32;
    ch.sig.code_phase0 = p0 + real'(ch.code_len * (ch.sig.sec_len > 0 ? ch.sig.sec_len : 1)) * 100.0 -
                         real'(r) / TWO_POW_32 * real'(n0);
    ch.sig.carrier_phase0 = -real'(doppler_hz) / SAMPLE_RATE * real'(n0);
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned m_of[8];
    int unsigned offsets[8];
    int unsigned per_block[longint];
    longint r, dump_block;
    int unsigned edge0, edge511, full_blocks, marker0, marker511;
    reset_dut();
    env.synth.set_filter(20.0e6);
    note($sformatf("%s, wide enough for M 12", env.synth.filter_str()));

    // Open loops; channel 0 starts on an epoch, the others start a block later
    r = longint'(63) <<< 21;
    dump_block = 9;
    m_of = '{1, 2, 3, 4, 5, 6, 1, 2};
    offsets = '{0, 511, 1, 510, 0, 256, 100, 511};
    foreach (m_of[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with { pilot == 1; doppler_hz == 700 * k - 2500; doppler_err_hz == 0; code_err_mchip == 0; })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = 6600;
      ch = boc_channel(k, scn, m_of[k], 1, 63, 63, k % 3 == 0 ? 5 : 0, 1, m_of[k] == 1 ? 0.1 : 0.03);
      ch.set_exact_rate(r, env.synth, gains_open(), gains_open());
      // No recovery: the energy test open, watchdog limit and WAIT at their ends
      ch.cfg[W_MON2][7:0] = 8'd0;
      ch.cfg[W_MON2][23:16] = 8'd255;
      ch.cfg[W_REC1][7:0] = 8'd255;
      place(ch, k == 0 ? 5 : 6, dump_block * BLOCK_SAMPLES + offsets[k], r, scn.doppler_hz);
      note($sformatf("%s, start block %0d, first epoch at %0d:%0d", boc_str(ch), ch.start_block, dump_block,
                     offsets[k]));
      setup_channel(ch);
      write_handover(ch);
      command(ch.channel, OP_START);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end

    // Markers on the dumps at offset 0, then on those at offset 511
    setup_meas(dump_block * BLOCK_SAMPLES, 2048);
    env.start_intake();
    env.wait_blocks(dump_block + 14);
    env.wait_offset(100);
    setup_meas((dump_block + 20) * BLOCK_SAMPLES + 511, 2048);
    env.wait_blocks(16);
    env.drain();

    // Dumps every 2,048 samples from the first, all channels in the same blocks
    edge0 = 0;
    edge511 = 0;
    foreach (chans[k]) begin
      int unsigned c, n;
      c = chans[k].channel;
      n = env.sb.seen_dump_tags[c].size();
      check(n >= 8, $sformatf("channel %0d: %0d dumps", c, n));
      for (int j = 0; j < int'(n); j++) begin
        longint s, want;
        s = sample_of(env.sb.seen_dump_tags[c][j]);
        want = dump_block * BLOCK_SAMPLES + offsets[k] + 2048 * j;
        check(s == want, $sformatf("channel %0d dump %0d at %0d, want %0d", c, j, s, want));
        if (s % BLOCK_SAMPLES == 0) edge0++;
        if (s % BLOCK_SAMPLES == BLOCK_SAMPLES - 1) edge511++;
        if (per_block.exists(s / BLOCK_SAMPLES)) per_block[s / BLOCK_SAMPLES]++;
        else per_block[s / BLOCK_SAMPLES] = 1;
      end
    end
    full_blocks = 0;
    foreach (per_block[b]) if (per_block[b] == CHANNELS_PER_ENGINE) full_blocks++;
    check(full_blocks >= 8, $sformatf("%0d blocks in which all eight channels dump", full_blocks));

    // Records on dumps at both edges
    marker0 = 0;
    marker511 = 0;
    foreach (chans[k]) begin
      for (int j = 0; j < env.sb.seen_rec[chans[k].channel].size(); j++) begin
        longint s;
        s = sample_of(env.sb.seen_rec[chans[k].channel][j].sample);
        if (s % BLOCK_SAMPLES == 0 && offsets[k] == 0) marker0++;
        if (s % BLOCK_SAMPLES == BLOCK_SAMPLES - 1 && offsets[k] == BLOCK_SAMPLES - 1) marker511++;
      end
    end
    check(edge0 >= 8 && edge511 >= 8 && marker0 >= 4 && marker511 >= 4,
          $sformatf("dumps at offset 0: %0d, at 511: %0d; records on them: %0d and %0d", edge0, edge511, marker0,
                    marker511));
    note($sformatf("%0d dumps at offset 0, %0d at offset 511, %0d blocks with all eight channels dumping, %0d and %0d records on dumps at offsets 0 and 511",
                   edge0, edge511, full_blocks, marker0, marker511));
    report_peak();
  endtask
endclass
