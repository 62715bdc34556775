// Front-end, C/N0 and MBOC tests

// Loop sets of the C/N0 tests. Code jitter costs prompt power three times faster
// for sine-BOC(1,1) than for BPSK-R, so both DLLs are narrow: about 12 Hz wide and
// 2 Hz (the accuracy runs' bandwidth) in tracking, with a gain of 4 BL T.
function automatic loop_gains_t gains_cn0_wide();
  return gains(0.25, 0.025, 0.10, 0.05, 0.0);
endfunction

function automatic loop_gains_t gains_cn0();
  return gains(0.06, 0.003, 0.0, 0.008, 0.0);
endfunction

// C/N0 against the synthesized value at 35, 40 and 45 dB-Hz, and a channel with no
// signal, at the recommended monitor settings and 1 ms integrations. The estimate of
// one channel over 33 ms at 35 dB-Hz scatters by about 0.6 dB, so four channels share
// that level and two the next, and the average runs over all records of a level.
class spt_test_cn0 extends spt_test_boc;
  real         filter_hz;
  bit          sine_boc;
  int unsigned run_blocks;
  // Records from this many samples after the start feed the average
  longint      settle_samples;

  function new(spt_env env, string name, real filter_hz, bit sine_boc, int unsigned run_blocks);
    super.new(env, name);
    this.filter_hz = filter_hz;
    this.sine_boc = sine_boc;
    this.run_blocks = run_blocks;
    settle_samples = 20 * 38400;
    max_cycles = longint'(run_blocks + 60) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  // A 1023-chip code at 1.023 Mcps, one epoch (1 ms) an integration. The handover
  // code error stays within 0.01 chip, because the 2 Hz DLL takes over a hundred
  // dumps to remove a larger one, and 0.02 chip left costs sine-BOC(1,1) 0.5 dB.
  function spt_chan cn0_channel(int unsigned c, int unsigned cn0_cdb);
    spt_chan_scn scn;
    spt_chan ch;
    scn = new();
    if (!scn.randomize() with {
          sec_len == 0;
          mp_on == 0;
          code_err_mchip inside {[-10:10]};
          doppler_err_hz inside {[-20:20]};
        })
      $fatal(1, "scenario randomization failed");
    scn.cn0_cdb = cn0_cdb;
    ch = code_channel(c, scn, 1023, 1023, CHIP_RATE_1, 0, 1, gains_cn0_wide(), gains_cn0());
    if (sine_boc) ch.set_boc(1, 1, 0.1, gains_cn0_wide(), gains_cn0());
    ch.set_recommended_monitor();
    return ch;
  endfunction

  // Code lock of a channel read at least once between two of its dumps
  int unsigned polls[int unsigned];
  int unsigned polled_locks[int unsigned];
  bit          stop_polls;

  task poll_lock(int unsigned channels[$]);
    while (!stop_polls) begin
      logic [31:0] data;
      env.wait_blocks(8);
      if (stop_polls) break;
      env.wait_late_window();
      foreach (channels[k]) begin
        env.rd(chan_addr(channels[k], CH_LOCK_STATUS), data);
        polls[channels[k]]++;
        if (data[0]) polled_locks[channels[k]]++;
      end
    end
  endtask

  virtual task run();
    spt_chan chans[$];
    spt_chan empty;
    int unsigned levels[7];
    reset_dut();
    env.synth.set_filter(filter_hz);
    env.model.keep_stat_log = 1'b1;
    note($sformatf("%s, %s at 1 ms, recommended monitor settings", env.synth.filter_str(),
                   sine_boc ? "sine-BOC(1,1)" : "BPSK-R(1)"));

    // Channels 0 to 6 at 35, 40 and 45 dB-Hz
    levels = '{3500, 3500, 3500, 3500, 4000, 4000, 4500};
    foreach (levels[k]) begin
      spt_chan ch;
      ch = cn0_channel(k, levels[k]);
      note($sformatf("%s, NBW %0d", boc_str(ch), ch.nbw));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end

    // Channel 7 handed over with no signal: its signal never reaches the synthesizer
    empty = cn0_channel(7, 4500);
    note($sformatf("channel 7 %s with no signal, NBW %0d", empty.signal_name, empty.nbw));
    write_cfg(empty);
    command(empty.channel, OP_COMMIT);
    load_code(empty);

    foreach (chans[k]) start_channel(chans[k], 2);
    start_channel(empty, 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    stop_polls = 1'b0;
    polls[empty.channel] = 0;
    polled_locks[empty.channel] = 0;
    fork
      poll_lock('{empty.channel});
    join_none
    env.wait_blocks(run_blocks);
    stop_polls = 1'b1;
    wait fork;
    env.drain();
    read_channel_state('{0, 1, 2, 3, 4, 5, 6, 7});

    check_cn0(chans, 3500);
    check_cn0(chans, 4000);
    check_cn0(chans, 4500);
    check_no_signal(empty);
    if (sine_boc) report_peak();
  endtask

  // Mean C/N0 of the channels at one level, in linear terms, against the synthesized
  // value. The mean takes every record from the channel's first code lock on, once
  // settle_samples have passed, and leaves out records in recovery. A sine-BOC record
  // can lack the code-lock flag only because its watchdog counted a side-high dump,
  // so taking only flagged records would favour the stronger dumps. Recoveries on the
  // main peak at 35 dB-Hz are printed, not failed: they follow from the recommended
  // watchdog limits at this C/N0, and the main-peak invariant still holds. The count
  // of records is checked per level, so that such a recovery on one channel leaves
  // the mean to the others.
  function void check_cn0(spt_chan chans[$], int unsigned cn0_cdb);
    real sum, mean_db, want_db, loss_db, predicted_db;
    int unsigned used, channels;
    string name;
    sum = 0.0;
    used = 0;
    channels = 0;
    loss_db = 0.0;
    foreach (chans[j]) begin
      spt_chan ch;
      real channel_sum, first_lock;
      int unsigned channel_used, recovering;
      longint start;
      ch = chans[j];
      if (ch.scn.cn0_cdb != cn0_cdb) continue;
      channels++;
      name = ch.signal_name;
      loss_db = ch.filter_loss_db();
      predicted_db = ch.expected_cn0_db();
      start = longint'(ch.start_block) * BLOCK_SAMPLES;
      channel_sum = 0.0;
      channel_used = 0;
      recovering = 0;
      first_lock = -1.0;
      for (int k = 0; k < env.sb.seen_rec[ch.channel].size(); k++) begin
        meas_rec_t r;
        longint s;
        r = env.sb.seen_rec[ch.channel][k];
        s = sample_of(r.sample);
        if (first_lock < 0.0 && r.flags[FLAG_CODE_LOCK]) first_lock = real'(s - start) / 38400.0;
        if (first_lock < 0.0) continue;
        if (r.flags[FLAG_RECOVERY]) recovering++;
        if (s - start < settle_samples || r.flags[FLAG_RECOVERY]) continue;
        channel_sum += $pow(10.0, real'(r.cn0) / 2560.0);
        channel_used++;
      end
      trace_errors(ch);
      note($sformatf("channel %0d: %0.2f dB-Hz over %0d records after lock, code lock from %0.1f ms, %0d records in recovery after it, %0d with the side-peak flag",
                     ch.channel, channel_used > 0 ? 10.0 * $log10(channel_sum / real'(channel_used)) : 0.0,
                     channel_used, first_lock, recovering, count_flag(ch.channel, FLAG_SIDE_PEAK)));
      sum += channel_sum;
      used += channel_used;
    end
    want_db = real'(cn0_cdb) / 100.0;
    check(channels > 0 && used >= 15 * channels,
          $sformatf("%0d records after lock at %0.1f dB-Hz, want at least 15 a channel over %0d channels", used,
                    want_db, channels));
    if (used == 0) return;
    mean_db = 10.0 * $log10(sum / real'(used));
    note($sformatf("%s at %0.1f dB-Hz: synthesized %0.2f dB-Hz, measured %0.2f dB-Hz (difference %0.2f dB) over %0d records of %0d channels; %s, whose correlation loss is %0.2f dB; %0.2f dB-Hz predicted at the monitor",
                   name, want_db, want_db, mean_db, mean_db - want_db, used, channels, env.synth.filter_str(),
                   loss_db, predicted_db));
    check(mean_db >= want_db - 1.0 && mean_db <= want_db + 1.0,
          $sformatf("%s: C/N0 %0.2f dB-Hz, synthesized %0.2f, limit 1 dB", name, mean_db, want_db));
  endfunction

  // No code lock on any dump, record or poll of the channel without a signal
  function void check_no_signal(spt_chan ch);
    int unsigned dumps, locked_dumps, records, locked_records;
    dumps = 0;
    locked_dumps = 0;
    for (int k = 0; k < env.model.stat_log[ch.channel].size(); k++) begin
      stat_entry_t entry;
      entry = env.model.stat_log[ch.channel][k];
      dumps++;
      if (!entry.current.code_lock) continue;
      locked_dumps++;
      note($sformatf("channel %0d without signal: code lock after dump %0d at %s (C/N0 %0.2f, recovery %b, side peak %b)",
                     ch.channel, k + 1, env.sb.tag_str(entry.sample), real'(entry.current.cn0) / 256.0,
                     entry.current.recovery, entry.current.side_peak));
    end
    records = env.sb.seen_rec[ch.channel].size();
    locked_records = 0;
    for (int k = 0; k < int'(records); k++) if (env.sb.seen_rec[ch.channel][k].flags[FLAG_CODE_LOCK]) locked_records++;
    note($sformatf("channel %0d without signal: code lock on %0d of %0d dumps (model), %0d of %0d records, %0d of %0d LOCK_STATUS reads",
                   ch.channel, locked_dumps, dumps, locked_records, records, polled_locks[ch.channel],
                   polls[ch.channel]));
    check(dumps >= 50, $sformatf("channel %0d: %0d dumps, want at least 50", ch.channel, dumps));
    check(records >= 30, $sformatf("channel %0d: %0d records", ch.channel, records));
    check(polls[ch.channel] >= dumps, $sformatf("channel %0d: %0d polls for %0d dumps", ch.channel, polls[ch.channel],
                                                dumps));
    check(locked_dumps == 0 && locked_records == 0 && polled_locks[ch.channel] == 0,
          $sformatf("channel %0d: code lock reported without a signal", ch.channel));
  endfunction
endclass

// MBOC tracked as sine-BOC(1,1) with the PCF through the 4 MHz filter: a pilot
// without and a data channel with a secondary code, on a 66-chip code so that the
// TMBOC pattern of 33 chips fits it exactly. The handover code error stays within
// 0.06 chip, so that lock is not reported while the code still pulls in from afar.
class spt_test_mboc extends spt_test_boc;
  int unsigned mboc;
  int unsigned run_blocks;

  function new(spt_env env, string name, int unsigned mboc, int unsigned run_blocks);
    super.new(env, name);
    this.mboc = mboc;
    this.run_blocks = run_blocks;
    max_cycles = longint'(run_blocks + 40) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    int unsigned channels[2];
    string kind;
    channels = '{1, 6};
    kind = mboc == MBOC_CBOC ? "CBOC" : "TMBOC";
    reset_dut();
    env.synth.set_filter(FILTER_DEFAULT);
    note($sformatf("%s tracked as BOC(1,1), %s", kind, env.synth.filter_str()));

    foreach (channels[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k == 0);
            mp_on == 0;
            code_err_mchip inside {[-60:60]};
            doppler_err_hz inside {[-40:40]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(6500, 6700);
      ch = boc_channel(channels[k], scn, 1, 1, 66, 66, k == 0 ? 0 : 5, 1, 0.1);
      ch.sig.mboc = mboc;
      ch.signal_name = $sformatf("%s %s as BOC(1,1)", kind, scn.pilot ? "pilot" : "data");
      note(boc_str(ch));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    env.wait_blocks(run_blocks);
    env.drain();
    read_channel_state('{channels[0], channels[1]});

    // Main peak on every record (the scoreboard), code error within 0.05 chip once lock holds
    foreach (chans[k]) begin
      spt_chan ch;
      int first_held, n;
      real worst;
      ch = chans[k];
      trace_errors(ch);
      n = env.sb.seen_rec[ch.channel].size();
      first_held = lock_held_from(ch);
      check(first_held >= 0 && first_held <= n / 2,
            $sformatf("channel %0d: lock held from record %0d of %0d", ch.channel, first_held, n));
      if (first_held < 0) continue;
      worst = 0.0;
      for (int j = first_held; j < n; j++) begin
        real e;
        e = ch.code_error(env.sb.seen_rec[ch.channel][j]);
        if (e < 0.0) e = -e;
        if (e > worst) worst = e;
      end
      note($sformatf("channel %0d %s: lock held from record %0d of %0d, worst code error after it %0.4f chip",
                     ch.channel, ch.signal_name, first_held, n, worst));
      check(worst <= 0.05, $sformatf("channel %0d: code error %0.4f chip after lock, limit 0.05", ch.channel, worst));
      check_kappa(ch, 6);
      check(count_flag(ch.channel, FLAG_RECOVERY) == 0,
            $sformatf("channel %0d: %0d records in recovery", ch.channel, count_flag(ch.channel, FLAG_RECOVERY)));
    end
    report_peak();
    check(env.sb.peak_checked >= env.sb.seen_rec[channels[0]].size() + env.sb.seen_rec[channels[1]].size(),
          $sformatf("main-peak invariant checked on %0d records", env.sb.peak_checked));
  endtask
endclass

// Channels handed over with no signal through a front end, BPSK-R(1) on channel 0
// and sine-BOC(1,1) on channel 1, at the recommended monitor settings. It repeats
// the no-signal channel of the filtered sine-BOC C/N0 test, so that a lock on noise
// shows apart from that test's C/N0 checks, which are the more fragile.
class spt_test_no_signal extends spt_test_cn0;
  function new(spt_env env, string name, real filter_hz, int unsigned run_blocks);
    super.new(env, name, filter_hz, 1'b0, run_blocks);
  endfunction

  virtual task run();
    spt_chan empty[2];
    reset_dut();
    env.synth.set_filter(filter_hz);
    env.model.keep_stat_log = 1'b1;
    note($sformatf("%s, no signal, 1 ms, recommended monitor settings", env.synth.filter_str()));
    foreach (empty[k]) begin
      sine_boc = k == 1;
      empty[k] = cn0_channel(k, 4500);
      note($sformatf("channel %0d %s with no signal, NBW %0d", k, empty[k].signal_name, empty[k].nbw));
      write_cfg(empty[k]);
      command(empty[k].channel, OP_COMMIT);
      load_code(empty[k]);
    end
    foreach (empty[k]) start_channel(empty[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(empty[0]));
    env.start_intake();
    stop_polls = 1'b0;
    foreach (empty[k]) begin
      polls[k] = 0;
      polled_locks[k] = 0;
    end
    fork
      poll_lock('{0, 1});
    join_none
    env.wait_blocks(run_blocks);
    stop_polls = 1'b1;
    wait fork;
    env.drain();
    read_channel_state('{0, 1});
    foreach (empty[k]) check_no_signal(empty[k]);
  endtask
endclass
