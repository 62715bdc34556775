// Sine-BOC record release and pilot recovery

// Held records at the top: second markers, STOP and START while held, and START
// right behind a channel's last record of a block
class spt_test_boc_release_overwrite extends spt_test_boc;
  typedef struct {
    longint unsigned      cycle;
    logic [SESSION_W-1:0] session;
    bit                   running;
  } session_event_t;

  typedef struct {
    logic [SAMPLE_TAG_W-1:0] sample;
    bit                      code_lock;
    bit                      side_peak;
    bit                      own_lock;
    int unsigned             window_seen;
    string                   how;
  } release_t;

  spt_chan              chans[$];
  int unsigned          window_of[3];
  logic [SESSION_W-1:0] session_of[NUM_CHANNELS];
  bit                   running_of[NUM_CHANNELS];
  session_event_t       events[NUM_CHANNELS][$];
  int unsigned          releases[string];
  int unsigned          races_on_dump;
  int unsigned          races_on_marker;
  int unsigned          stale_markers;
  int unsigned          opening_markers;
  int unsigned          race_channel[$];
  dump_rec_t            race_record[$];
  longint unsigned      race_delay[$];
  longint               meas_first;
  longint               meas_period;

  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 1000 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
    foreach (session_of[c]) begin
      session_of[c] = '0;
      running_of[c] = 1'b0;
    end
    races_on_dump = 0;
    races_on_marker = 0;
    stale_markers = 0;
    opening_markers = 0;
  endfunction

  // START or STOP, with the session the test expects it to open
  task issue(int unsigned c, logic [1:0] op);
    session_event_t event_now;
    logic [31:0] status;
    session_of[c]++;
    running_of[c] = op == OP_START;
    event_now.cycle = env.cycle;
    event_now.session = session_of[c];
    event_now.running = running_of[c];
    events[c].push_back(event_now);
    command(c, op);
    env.rd(chan_addr(c, CH_COMMAND), status);
    check(status[23:16] == session_of[c] && status[0] == running_of[c],
          $sformatf("channel %0d: status %08h after %s, want session %0d", c, status, op == OP_START ? "START" : "STOP",
                    session_of[c]));
  endtask

  // The channel's last accepted marker has not yet given a record
  function bit record_held(int unsigned c);
    logic [SAMPLE_TAG_W-1:0] sample;
    int found;
    found = -1;
    for (int k = env.sb.seen_recs[c].size() - 1; k >= 0 && found < 0; k--)
      if (env.sb.seen_recs[c][k].kind == REC_MARKER) found = k;
    if (found < 0 || env.sb.seen_recs[c][found].session != session_of[c] || !running_of[c]) return 1'b0;
    sample = env.sb.seen_recs[c][found].sample;
    for (int k = 0; k < env.sb.seen_rec[c].size(); k++) if (env.sb.seen_rec[c][k].sample == sample) return 1'b0;
    for (int k = 0; k < env.model.exp_rec[c].size(); k++) if (env.model.exp_rec[c][k].sample == sample) return 1'b0;
    return 1'b1;
  endfunction

  function spt_chan chan_of(int unsigned c);
    foreach (chans[k]) if (chans[k].channel == c) return chans[k];
    return null;
  endfunction

  // Late window in which a channel holds a record, within a number of blocks
  task wait_held(int unsigned c, int unsigned blocks, output bit found);
    found = 1'b0;
    for (int b = 0; b < int'(blocks) && !found; b++) begin
      env.wait_late_window();
      found = record_held(c);
    end
    check(found, $sformatf("channel %0d: no held record in %0d late windows", c, blocks));
  endtask

  // A start block holding a measurement sample well before the channel's first
  // dump, so that the new session opens with a marker; 0 if none
  function int unsigned opening_block(spt_chan ch, int unsigned from, int unsigned to);
    for (int unsigned b = from; b <= to; b++) begin
      longint first, k, sample;
      first = longint'(b) * BLOCK_SAMPLES;
      k = (first - meas_first + meas_period - 1) / meas_period;
      sample = meas_first + k * meas_period;
      if (sample >= first + BLOCK_SAMPLES) continue;
      if (ch.next_boundary(first) > sample + 64) return b;
    end
    return 0;
  endfunction

  // START while the channel holds a record, for a start block at least four
  // blocks ahead whose measurement sample comes before the first dump
  task restart_held(int unsigned c);
    bit found;
    int unsigned fill, start;
    wait_held(c, 20, found);
    if (!found) return;
    fill = env.model.fill_block();
    start = opening_block(chan_of(c), fill + 4, fill + 40);
    check(start != 0, $sformatf("channel %0d: no start block after %0d opens with a marker", c, fill + 4));
    if (start == 0) start = fill + 4;
    chan_of(c).handover(start);
    write_handover(chan_of(c));
    issue(c, OP_START);
    note($sformatf("channel %0d: START for block %0d while a record is held, in block %0d", c, start, fill));
  endtask

  // START a number of cycles behind the channel's last dump-bus record of a
  // block, so that the session event meets that record inside the loop processor.
  // A marker is taken only while an earlier record is held, so that it is the
  // second marker.
  task race_start(int unsigned c, bit want_marker, bit need_held, int unsigned delay, int unsigned tries,
                  output bit done);
    spt_chan ch;
    ch = chan_of(c);
    done = 1'b0;
    for (int t = 0; t < int'(tries) && !done; t++) begin
      logic [31:0] fill;
      int n;
      bit held_before;
      env.wait_late_window();
      held_before = record_held(c);
      fill = env.model.fill_block();
      ch.handover(fill + 2);
      write_handover(ch);

      // The block being filled is handed over next; its records of c are then due
      env.wait_blocks(1);
      n = env.model.exp_dump[c].size();
      if (n == 0 || (env.model.exp_dump[c][n - 1].kind == REC_MARKER) != want_marker) continue;
      if (need_held && !held_before) continue;
      while (env.model.exp_dump[c].size() != 0) @(posedge env.vif.clk);
      env.wait_cycles(delay);
      issue(c, OP_START);
      race_channel.push_back(c);
      race_record.push_back(env.sb.seen_recs[c][$]);
      race_delay.push_back(events[c][$].cycle - env.sb.seen_cycles[c][$]);
      note($sformatf("channel %0d: START for block %0d issued %0d cycles after its last %s on dump_bus", c,
                     fill + 2, race_delay[$], want_marker ? "marker" : "dump"));
      done = 1'b1;
    end
  endtask

  virtual task run();
    int unsigned ids[3];
    bit found;
    reset_dut();
    note(env.synth.filter_str());
    env.model.keep_stat_log = 1'b1;

    // BOC(1,1) channels with WINDOW 1, 2 and 3
    ids = '{1, 2, 4};
    window_of = '{1, 2, 3};
    foreach (ids[k]) begin
      spt_chan_scn scn;
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            pilot == (k != 1);
            code_err_mchip inside {[-60:60]};
            doppler_err_hz inside {[-20:20]};
          })
        $fatal(1, "scenario randomization failed");
      scn.cn0_cdb = $urandom_range(6500, 6700);
      ch = boc_channel(ids[k], scn, 1, 1, 63, 63, k == 1 ? 3 : 0, 1, 0.1);
      ch.cfg[CH_MON1 / 4][23:16] = 8'(window_of[k]);
      note($sformatf("%s, WINDOW %0d", boc_str(ch), window_of[k]));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) begin
      chans[k].handover(2);
      write_handover(chans[k]);
      issue(chans[k].channel, OP_START);
    end

    // A period under one integration (2,365 samples), so markers overtake held records
    meas_first = 2 * BLOCK_SAMPLES + 300;
    meas_period = 3 * BLOCK_SAMPLES + 77;
    setup_meas(meas_first, int'(meas_period));
    env.sb.start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        env.sb.watch_sessions();
      end
    join_none
    env.start_intake();
    env.wait_blocks(40);

    // STOP of the WINDOW 3 channel while it holds a record, then a new session
    wait_held(4, 20, found);
    if (found) begin
      issue(4, OP_STOP);
      note("channel 4: STOP while a record is held");
    end
    env.wait_blocks(3);
    env.wait_late_window();
    chan_of(4).handover(env.model.fill_block() + 2);
    write_handover(chan_of(4));
    issue(4, OP_START);

    // START of running channels while they hold a record. The old session runs
    // on for four blocks or more, and its records must be dropped.
    env.wait_blocks(8);
    restart_held(2);
    env.wait_blocks(16);
    restart_held(4);
    env.wait_blocks(8);
    restart_held(1);
    env.wait_blocks(30);

    // START behind a dump and behind a marker on every channel, at once, well
    // inside the 400 cycles, near their end, and once past them
    foreach (ids[k]) begin
      bit done;
      int unsigned dump_delay[3];
      int unsigned marker_delay[3];
      dump_delay = '{0, 300, 450};
      marker_delay = '{150, 0, 330};
      race_start(ids[k], 1'b0, 1'b0, dump_delay[k], 12, done);
      if (done) races_on_dump++;
      env.wait_blocks(6);
      race_start(ids[k], 1'b1, window_of[k] > 1, marker_delay[k], 12, done);
      if (done) races_on_marker++;
      env.wait_blocks(6);
    end

    // START behind a second marker across the window, in steps of one cycle
    // where the marker's fate turns (near 24 cycles) and of 60 cycles after that
    for (int unsigned delay = 0; delay < 400; delay += delay < 16 ? 4 : (delay < 32 ? 1 : 60)) begin
      bit done;
      race_start(races_on_marker % 2 == 0 ? 2 : 4, 1'b1, 1'b1, delay, 12, done);
      if (done) races_on_marker++;
      env.wait_blocks(3);
    end
    env.wait_blocks(40);

    // Periods over three integrations, so that windows complete
    env.wait_late_window();
    setup_meas((longint'(env.model.fill_block()) + 3) * BLOCK_SAMPLES + 200, 16 * BLOCK_SAMPLES + 77);
    env.wait_blocks(120);
    env.drain();

    // Every field against the model, and the release rule on its own
    foreach (chans[k]) check_releases(chans[k], window_of[k]);
    foreach (releases[how]) note($sformatf("%0d records released %s", releases[how], how));
    check(releases.exists("by a second marker before any window dump"),
          "no record released by a second marker before any window dump");
    check(releases.exists("by a second marker after part of the window"),
          "no record released by a second marker after part of the window");
    check(releases.exists("at the end of the window"), "no record released at the end of its window");
    check(releases.exists("by STOP"), "no record released by STOP");
    check(releases.exists("by START"), "no record released by START");
    check(stale_markers > 0, "no marker of an old session after a START");
    check(opening_markers >= 2, $sformatf("%0d sessions opened with a marker right after START released a held record, want at least 2",
                                          opening_markers));
    check(races_on_dump == 3 && races_on_marker == 30,
          $sformatf("%0d START right behind a dump and %0d behind a marker, want 3 and 30", races_on_dump,
                    races_on_marker));
    note($sformatf("%0d sessions opened with a marker after START released a held record", opening_markers));
    note($sformatf("%0d markers of old sessions, %0d session events, %0d records within %0d cycles of one: %0d optional outputs kept, %0d dropped",
                   stale_markers, env.sb.session_events, env.sb.races, env.sb.race_cycles, env.sb.optional_kept,
                   env.sb.optional_dropped));
    report_races();
    foreach (chans[k]) report_track(chans[k], 3, 0.05, 1'b1);
    report_peak();
  endtask

  // Outcome of each START behind a record: the record's output seen or not
  function void report_races();
    string line;
    line = "";
    foreach (race_record[k]) begin
      bit kept;
      int unsigned c;
      c = race_channel[k];
      kept = 1'b0;
      if (race_record[k].kind == REC_MARKER) begin
        for (int j = 0; j < env.sb.seen_rec[c].size(); j++) if (env.sb.seen_rec[c][j].sample == race_record[k].sample) kept = 1'b1;
      end else begin
        for (int j = 0; j < env.sb.seen_upds[c].size(); j++)
          if (env.sb.seen_upds[c][j].session == race_record[k].session &&
              env.sb.seen_upds[c][j].apply_block == race_record[k].sample[SAMPLE_TAG_W-1:OFFSET_W] + 32'd2)
            kept = 1'b1;
      end
      line = {line, $sformatf(" %0d:%s+%0d:%s", c, race_record[k].kind == REC_MARKER ? "marker" : "dump", race_delay[k],
                              kept ? "kept" : "dropped")};
    end
    note($sformatf("START behind a record (channel:record+cycles:outcome):%s", line));
  endfunction

  function void count_release(string how);
    if (releases.exists(how)) releases[how]++;
    else releases[how] = 1;
  endfunction

  // Release rule of the specification, run on the channel's dump bus and the
  // session events the test issued. The code lock and side-peak flags of each
  // dump are the model's monitor results, the rest is counted here.
  function void check_releases(spt_chan ch, int unsigned window);
    int unsigned c, stat_index, event_index, seen_index, dropped_optional;
    logic [SESSION_W-1:0] session;
    bit running, lock_now, held, opening;
    release_t hold;
    release_t want[$];
    logic [SAMPLE_TAG_W-1:0] last_sample;
    c = ch.channel;
    session = '0;
    running = 1'b0;
    lock_now = 1'b0;
    held = 1'b0;
    opening = 1'b0;
    stat_index = 0;
    event_index = 0;
    for (int k = 0; k <= env.sb.seen_recs[c].size(); k++) begin
      dump_rec_t rec;
      longint unsigned at;
      at = k < env.sb.seen_recs[c].size() ? env.sb.seen_cycles[c][k] : '1;

      // Session events before this record: a held record goes out at once
      while (event_index < events[c].size() && events[c][event_index].cycle < at) begin
        if (held) begin
          hold.side_peak = 1'b1;
          if (hold.window_seen == 0) hold.code_lock = hold.own_lock;
          hold.how = events[c][event_index].running ? "by START" : "by STOP";
          want.push_back(hold);
          held = 1'b0;
          opening = events[c][event_index].running;
        end else begin
          opening = 1'b0;
        end
        session = events[c][event_index].session;
        running = events[c][event_index].running;
        lock_now = 1'b0;
        event_index++;
      end
      if (k == env.sb.seen_recs[c].size()) break;
      rec = env.sb.seen_recs[c][k];
      if (rec.session != session || !running) begin
        if (rec.kind == REC_MARKER) stale_markers++;
        continue;
      end
      if (opening && rec.kind == REC_MARKER) opening_markers++;
      opening = 1'b0;

      // Accepted dump: the model's lock after it, and the held record's window
      if (rec.kind == REC_DUMP) begin
        stat_entry_t entry;
        if (stat_index >= env.model.stat_log[c].size() || env.model.stat_log[c][stat_index].sample != rec.sample) begin
          check(1'b0, $sformatf("channel %0d: dump at %s has no monitor result of the model", c,
                                env.sb.tag_str(rec.sample)));
          return;
        end
        entry = env.model.stat_log[c][stat_index];
        stat_index++;
        lock_now = entry.current.code_lock;
        if (held && sample_of(rec.sample) > sample_of(hold.sample)) begin
          hold.window_seen++;
          hold.code_lock &= entry.current.code_lock;
          hold.side_peak |= entry.current.side_peak;
          if (hold.window_seen == window) begin
            hold.how = "at the end of the window";
            want.push_back(hold);
            held = 1'b0;
          end
        end
        continue;
      end

      // Accepted marker: release the held record early, then hold this one
      if (held) begin
        hold.how = hold.window_seen == 0 ? "by a second marker before any window dump" :
                   "by a second marker after part of the window";
        if (hold.window_seen == 0) hold.code_lock = hold.own_lock;
        hold.side_peak = 1'b1;
        want.push_back(hold);
      end
      hold.sample = rec.sample;
      hold.own_lock = lock_now;
      hold.code_lock = 1'b1;
      hold.side_peak = 1'b0;
      hold.window_seen = 0;
      held = 1'b1;
    end

    // One record for each expected release, in order; a record near a session event may be missing
    seen_index = 0;
    dropped_optional = 0;
    foreach (want[j]) begin
      meas_rec_t got;
      string key;
      key = env.sb.rec_key(c, want[j].sample);
      if (seen_index >= env.sb.seen_rec[c].size() || env.sb.seen_rec[c][seen_index].sample != want[j].sample) begin
        if (env.sb.optional_rec.exists(key)) begin
          dropped_optional++;
          continue;
        end
        check(1'b0, $sformatf("channel %0d: no record for the accepted marker at %s (released %s)", c,
                              env.sb.tag_str(want[j].sample), want[j].how));
        continue;
      end
      got = env.sb.seen_rec[c][seen_index];
      seen_index++;
      count_release(want[j].how);
      if (env.sb.loose_rec.exists(key) && env.sb.loose_rec[key][FLAG_CODE_LOCK]) continue;
      check(got.flags[FLAG_CODE_LOCK] == want[j].code_lock && got.flags[FLAG_SIDE_PEAK] == want[j].side_peak,
            $sformatf("channel %0d record at %s released %s after %0d window dumps: code lock %b side peak %b, want %b %b",
                      c, env.sb.tag_str(want[j].sample), want[j].how, want[j].window_seen,
                      got.flags[FLAG_CODE_LOCK], got.flags[FLAG_SIDE_PEAK], want[j].code_lock,
                      want[j].side_peak));
    end
    check(seen_index == env.sb.seen_rec[c].size(),
          $sformatf("channel %0d: %0d records, %0d of them matched to accepted markers in order", c,
                    env.sb.seen_rec[c].size(), seen_index));
    for (int k = 1; k < env.sb.seen_rec[c].size(); k++) begin
      last_sample = env.sb.seen_rec[c][k - 1].sample;
      check(sample_of(env.sb.seen_rec[c][k].sample) > sample_of(last_sample),
            $sformatf("channel %0d: record at %s after one at %s", c, env.sb.tag_str(env.sb.seen_rec[c][k].sample),
                      env.sb.tag_str(last_sample)));
    end
    note($sformatf("channel %0d (WINDOW %0d): %0d accepted markers released, %0d records, %0d near a session event missing, %0d still held at the end",
                   c, window, want.size(), env.sb.seen_rec[c].size(), dropped_optional, held));
  endfunction
endclass

// Recovery of a pilot and a data channel handed over about a chip off, with the
// recommended monitor settings and a wide set without integrators
class spt_test_boc_pilot_recovery extends spt_test_boc;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 1500 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan chans[$];
    real offsets[2];
    int unsigned run_blocks;
    int unsigned cn0_low;
    reset_dut();
    note(env.synth.filter_str());
    // Lowest C/N0 in cdB-Hz; 5700 gives an integration of 2,365 samples the
    // signal-to-noise ratio of a 1 ms integration at 45 dB-Hz
    if (!$value$plusargs("CN0_CDB=%d", cn0_low)) cn0_low = 0;
    offsets = '{1.0, -1.05};
    run_blocks = 1300;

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
      scn.cn0_cdb = cn0_low == 0 ? $urandom_range(6500, 6700) : $urandom_range(cn0_low, cn0_low + 100);
      ch = boc_channel(2 + 3 * k, scn, 1, 1, 63, 63, k == 0 ? 0 : 3, 1, 0.1);
      limit_lag_one(ch);
      ch.set_recommended_monitor();
      ch.code_offset = offsets[k];
      check(ch.cfg[CH_COEF_WIDE / 4 + COEF_DLL_K2] == 0 && ch.cfg[CH_COEF_WIDE / 4 + COEF_PLL_K3] == 0 &&
            ch.cfg[CH_COEF_WIDE / 4 + COEF_FLL_K2] == 0,
            $sformatf("channel %0d: wide set with an integrator (DLL_K2 %08h PLL_K3 %08h FLL_K2 %08h)", ch.channel,
                      ch.cfg[CH_COEF_WIDE / 4 + COEF_DLL_K2], ch.cfg[CH_COEF_WIDE / 4 + COEF_PLL_K3],
                      ch.cfg[CH_COEF_WIDE / 4 + COEF_FLL_K2]));
      note($sformatf("%s, recommended monitor settings", boc_str(ch)));
      setup_channel(ch);
      env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    for (int b = 0; b < int'(run_blocks); b += 100) begin
      env.wait_blocks(100);
      env.wait_late_window();
      read_channel_state('{2, 5});
      note($sformatf("block %0d: sweeps started %0d and %0d, %0d and %0d records", env.model.fill_block(),
                     sweeps_started(2), sweeps_started(5), env.sb.seen_rec[2].size(), env.sb.seen_rec[5].size()));
    end
    env.drain();
    foreach (chans[k]) check_return(chans[k]);
    report_peak();
  endtask

  function real rate_error(spt_chan ch, meas_rec_t r);
    return real'($signed(r.carrier_rate)) / TWO_POW_32 * SAMPLE_RATE - ch.sig.doppler_at(real'(sample_of(r.sample)));
  endfunction

  // Carrier rate errors of every record for the log, R marking records in recovery
  function string rate_errors(spt_chan ch);
    string s;
    s = "";
    for (int k = 0; k < env.sb.seen_rec[ch.channel].size(); k++)
      s = {s, $sformatf(" %0.0f%s", rate_error(ch, env.sb.seen_rec[ch.channel][k]),
                        env.sb.seen_rec[ch.channel][k].flags[FLAG_RECOVERY] ? "R" : "")};
    return s;
  endfunction

  // After the last record in recovery: code lock, carrier lock within 40
  // integrations and held to the end, and the carrier rate on the Doppler
  function void check_return(spt_chan ch);
    int unsigned c, n, first_after, held_from, rate_count;
    longint return_at, lock_at, bound;
    real worst, sum, mean;
    c = ch.channel;
    n = env.sb.seen_rec[c].size();
    trace_errors(ch);
    first_after = n;
    for (int k = int'(n) - 1; k >= 0; k--) begin
      if (env.sb.seen_rec[c][k].flags[FLAG_RECOVERY]) break;
      first_after = k;
    end
    check(sweeps_started(c) >= 1 && first_after > 0 && first_after < n,
          $sformatf("channel %0d: %0d sweeps, first record after the last recovery %0d of %0d", c, sweeps_started(c),
                    first_after, n));
    if (first_after == 0 || first_after >= n) return;
    return_at = sample_of(env.sb.seen_rec[c][first_after].sample);
    note($sformatf("channel %0d: carrier rate error of each record in Hz:%s", c, rate_errors(ch)));

    // First record from which code and carrier lock hold to the end
    held_from = n;
    for (int k = int'(n) - 1; k >= int'(first_after); k--) begin
      meas_rec_t r;
      r = env.sb.seen_rec[c][k];
      if (!(r.flags[FLAG_CODE_LOCK] && r.flags[FLAG_CARRIER_LOCK])) break;
      held_from = k;
    end
    bound = longint'(40.0 * ch.integ_samples);
    lock_at = held_from < n ? sample_of(env.sb.seen_rec[c][held_from].sample) : -1;
    check(held_from < n && lock_at - return_at <= bound,
          $sformatf("channel %0d (%s): code and carrier lock from sample %0d, %0d samples after the return at %0d, bound %0d (40 integrations)",
                    c, ch.scn.pilot ? "pilot" : "data", lock_at, lock_at - return_at, return_at, bound));
    check(n - held_from >= 24, $sformatf("channel %0d: %0d records with lock held at the end, want at least 24", c,
                                         n - held_from));

    // Carrier rate against the synthesized Doppler while lock holds, from the
    // ninth record on, past the transient of the return. A rate that runs off is
    // kHz away at 2,365 samples an integration, while phase jitter moves single
    // records by up to about 200 Hz at 57 dB-Hz.
    worst = 0.0;
    sum = 0.0;
    rate_count = 0;
    for (int k = int'(held_from) + 8; k < int'(n); k++) begin
      meas_rec_t r;
      real error;
      r = env.sb.seen_rec[c][k];
      error = rate_error(ch, r);
      if ((error < 0.0 ? -error : error) > worst) worst = error < 0.0 ? -error : error;
      sum += error;
      rate_count++;
    end
    mean = rate_count > 0 ? sum / real'(rate_count) : 0.0;
    check(rate_count > 0 && worst < 400.0 && (mean < 0.0 ? -mean : mean) < 20.0,
          $sformatf("channel %0d: carrier rate against the Doppler over %0d records, mean %0.1f Hz (limit 20), worst %0.1f Hz (limit 400)",
                    c, rate_count, mean, worst));
    report_track(ch, 6, 0.05, 1'b1);
    note($sformatf("channel %0d (%s): %0d sweeps, carrier rate error %0.0f Hz on the last record in recovery, return at sample %0d, lock held from %0d (%0.1f integrations later), carrier rate error mean %0.1f Hz, worst %0.1f Hz over %0d records",
                   c, ch.scn.pilot ? "pilot" : "data", sweeps_started(c),
                   rate_error(ch, env.sb.seen_rec[c][first_after - 1]), return_at, lock_at,
                   real'(lock_at - return_at) / ch.integ_samples, mean, worst, rate_count));
  endfunction
endclass
