// Lock-time tests of the loop-processor testbench

  localparam longint unsigned LOCK_NSAMP = 38400;
  localparam longint unsigned TAG_SPAN = 64'd1 << SAMPLE_TAG_W;
  localparam longint unsigned LOCK_TIME_LIMIT = 64'hFFFF_FFFF;

  // What the record of one marker must carry
  typedef struct {
    logic [31:0]     lock_time;
    longint unsigned at;
    bit              locked;
    bit              cleared;
  } lock_note_t;

  // Reported lock of each channel after its last dump, and the sample of the dump that set it
  bit              lock_now [MAX_CHANNELS];
  longint unsigned lock_rise [MAX_CHANNELS];
  lock_note_t      lock_want [MAX_CHANNELS][$];

  // What the records showed
  int lock_records;
  int lock_zero_unlocked;
  int lock_zero_locked;
  int lock_grew;
  int lock_restarted;
  int lock_wrapped;
  int lock_below_limit;
  int lock_clamped;
  int lock_new_session;
  int lock_held_kept;
  lock_note_t      lock_last [MAX_CHANNELS];
  logic [31:0]     lock_last_nonzero [MAX_CHANNELS];
  bit              lock_last_valid [MAX_CHANNELS];

  // Lock time that the record of a marker at sample `at` must carry
  function automatic logic [31:0] lock_expect(int c, longint unsigned at);
    longint unsigned distance;
    if (!lock_now[c]) return 32'd0;
    distance = at - lock_rise[c];
    return distance > LOCK_TIME_LIMIT ? 32'hFFFF_FFFF : 32'(distance);
  endfunction

  // Note the reported lock that the model holds after a dump at sample `at`
  function automatic void lock_follow(int c, longint unsigned at);
    bit locked;
    locked = env.model.code_lock(c);
    if (locked && !lock_now[c]) lock_rise[c] = at;
    lock_now[c] = locked;
  endfunction

  // Compare the records of a channel with the lock times noted at their markers
  function automatic void lock_check_records(int c);
    meas_rec_t mrec;
    lock_note_t want;
    bit grew;
    while (env.seen_rec[c].size() != 0) begin
      mrec = env.seen_rec[c].pop_front();
      lock_records++;
      if (lock_want[c].size() == 0) begin
        env.error($sformatf("lock time: record of channel %0d at %h that no marker asked for", c,
                            mrec.sample));
        continue;
      end
      want = lock_want[c].pop_front();
      if (mrec.lock_time !== want.lock_time)
        env.error($sformatf("lock time of channel %0d at sample %h: %0d seen, %0d expected", c,
                            mrec.sample, mrec.lock_time, want.lock_time));
      if (want.cleared && mrec.flags[FLAG_CODE_LOCK] !== 1'b0)
        env.error($sformatf("lock time: held record of channel %0d at %h kept its lock flag", c,
                            mrec.sample));

      // Sort the record into the cases the test means to reach
      if (want.lock_time == 0 && !want.locked) lock_zero_unlocked++;
      if (want.lock_time == 0 && want.locked) lock_zero_locked++;
      if (want.lock_time == 32'hFFFF_FFFF) lock_clamped++;
      if (want.lock_time == 32'hFFFF_FFFE) lock_below_limit++;
      if (want.cleared && want.lock_time != 0) lock_held_kept++;
      if (want.lock_time != 0 && want.lock_time != 32'hFFFF_FFFF
          && SAMPLE_TAG_W'(want.at) < SAMPLE_TAG_W'(want.at - longint'(want.lock_time)))
        lock_wrapped++;
      grew = lock_last_valid[c] && want.lock_time != 0 && lock_last[c].lock_time != 0
             && want.lock_time != 32'hFFFF_FFFF
             && longint'(want.lock_time) - longint'(lock_last[c].lock_time)
                == longint'(want.at - lock_last[c].at);
      if (grew) lock_grew++;
      else if (lock_last_valid[c] && want.lock_time != 0 && lock_last_nonzero[c] != 0
               && want.lock_time < lock_last_nonzero[c])
        lock_restarted++;
      if (!lock_last_valid[c]) lock_last_nonzero[c] = 0;
      if (want.lock_time != 0) lock_last_nonzero[c] = want.lock_time;
      lock_last[c] = want;
      lock_last_valid[c] = 1'b1;
    end
  endfunction

  // Wait for the outputs, feed updates of a sine-BOC channel back, check the records
  task automatic lock_collect(int c);
    wait_idle(0);
    while (env.seen_upd[c].size() != 0) begin
      nco_upd_t upd;
      upd = env.seen_upd[c].pop_front();
      if (boc_links[c] != null) boc_links[c].take_update(upd);
    end
    env.seen_stat[c].delete();
    lock_check_records(c);
  endtask

  // Marker of a channel at sample `at`, with the lock time its record must carry; `cleared`
  // marks a held record whose window will clear its lock flag
  task automatic lock_marker(int c, longint unsigned at, bit cleared = 1'b0);
    lock_note_t note;
    env.chan[c].last_sample = at;
    env.push(env.chan[c].make_marker(at));
    note.lock_time = lock_expect(c, at);
    note.at = at;
    note.locked = lock_now[c];
    note.cleared = cleared;
    lock_want[c].push_back(note);
    lock_collect(c);
  endtask

  // BPSK-R dump at sample `at`: a strong prompt, or nothing at all
  task automatic lock_dump(int c, longint unsigned at, bit present);
    dump_rec_t rec;
    lp_chan_stim ch;
    ch = env.chan[c];
    rec = '0;
    rec.kind = REC_DUMP;
    rec.channel = CHANNEL_W'(c);
    rec.session = ch.tag;
    rec.gen = ch.gen;
    rec.sample = SAMPLE_TAG_W'(at);
    rec.code_rate = ch.code_rate;
    rec.carrier_rate = ch.carrier_rate;
    if (present) begin
      rec.acc[CORR_P] = '{re: ACC_W'(1 << 22), im: ACC_W'($urandom_range(0, 4000))};
      rec.acc[CORR_E1] = '{re: ACC_W'(1 << 21), im: '0};
      rec.acc[CORR_L1] = '{re: ACC_W'(1 << 21), im: '0};
    end
    rec.nsamp = NSAMP_W'(LOCK_NSAMP);
    rec.power_ref = POWER_W'(60 * 512 * 256);
    ch.last_sample = at;
    ch.last_dump = at;
    env.push(rec);
    lock_collect(c);
    lock_follow(c, at);
  endtask

  function automatic void lock_plan_check(int c, bit want, string where);
    if (lock_now[c] != want)
      env.error($sformatf("lock time: channel %0d has lock %0b %s, the stimulus meant %0b", c,
                          lock_now[c], where, want));
  endfunction

  // A new session: the test's own view of the lock starts clear
  task automatic lock_session(int c, bit running);
    if (running) env.start(c);
    else env.stop(c);
    lock_now[c] = 1'b0;
    lock_last_valid[c] = 1'b0;
  endtask

  // One pass on a BPSK-R channel: set, lost, set again across the tag wrap, clamp, new session
  task automatic lock_pass_bpsk(int c, int lock_on, int lock_off);
    lp_chan_stim ch;
    longint unsigned t;
    longint unsigned rise;
    int rise_index;
    ch = env.chan[c];
    bring_up(c);
    for (int b = 0; b < 2; b++) begin
      ch.bank[b].pilot = 1'b1;
      ch.bank[b].mode_word = 32'h2;
      ch.bank[b].sig_thr = 8'd40;
      ch.bank[b].avg_shift = 4'd0;
      ch.bank[b].lock_on = 8'(lock_on);
      ch.bank[b].lock_off = 8'(lock_off);
      ch.bank[b].aid_word = {8'h0, aiding_scale(CHIP_10_HZ, L5_HZ)};
    end
    env.queue_bank(c, ch.gen[0]);
    lock_now[c] = 1'b0;
    lock_last_valid[c] = 1'b0;

    // Place the second lock on the last dump before the sample tag wraps
    rise_index = (lock_on + 3) + lock_off + lock_on;
    t = TAG_SPAN - 5000 - longint'(rise_index) * LOCK_NSAMP + TAG_SPAN * longint'($urandom_range(0, 3));
    $display("[%0d] lock time: channel %0d, LOCK_ON %0d, LOCK_OFF %0d, first dump at %h", env.cycle,
             c, lock_on, lock_off, t + LOCK_NSAMP);

    // Before any dump, then lock set on dump LOCK_ON; a marker on that dump's sample reads 0
    lock_marker(c, t + 100);
    for (int k = 1; k <= lock_on + 3; k++) begin
      t += LOCK_NSAMP;
      lock_dump(c, t, 1'b1);
      lock_plan_check(c, k >= lock_on, $sformatf("after present dump %0d", k));
      lock_marker(c, k == lock_on ? t : t + longint'($urandom_range(1, LOCK_NSAMP - 1)));
    end

    // Lost after LOCK_OFF dumps without signal; until then the lock time grows
    for (int k = 1; k <= lock_off; k++) begin
      t += LOCK_NSAMP;
      lock_dump(c, t, 1'b0);
      lock_plan_check(c, k < lock_off, $sformatf("after absent dump %0d", k));
      lock_marker(c, t + longint'($urandom_range(0, LOCK_NSAMP - 1)));
    end

    // Set again just before the tag wraps; markers after the wrap count from there
    for (int k = 1; k <= lock_on + 2; k++) begin
      t += LOCK_NSAMP;
      lock_dump(c, t, 1'b1);
      lock_plan_check(c, k >= lock_on, $sformatf("after present dump %0d of the relock", k));
      lock_marker(c, t + longint'($urandom_range(0, LOCK_NSAMP - 1)));
    end
    rise = lock_rise[c];
    if (rise % TAG_SPAN != TAG_SPAN - 5000)
      env.error($sformatf("lock time: relock of channel %0d at %h, not just below the wrap", c, rise));

    // A lock dump far in the past: around 2^32 samples, then 2^36 and 2^40
    t = rise + 64'hFFFF_FFFF - 40000;
    lock_dump(c, t, 1'b1);
    lock_marker(c, rise + 64'hFFFF_FFFE);
    lock_marker(c, rise + 64'hFFFF_FFFF);
    lock_marker(c, rise + 64'h1_0000_0000);
    lock_marker(c, rise + 64'h1_0000_0001);
    t = rise + (64'd1 << 36);
    lock_dump(c, t, 1'b1);
    lock_marker(c, t + 3);
    t = rise + (64'd1 << 40) + 5;
    lock_dump(c, t, 1'b1);
    lock_marker(c, t + 4);
    lock_plan_check(c, 1'b1, "after the far dumps");

    // A session event clears the lock; the new session counts from its own lock dump
    lock_session(c, 1'b1);
    lock_marker(c, t + 10);
    for (int k = 1; k <= lock_on + 1; k++) begin
      t += LOCK_NSAMP;
      lock_dump(c, t, 1'b1);
      lock_plan_check(c, k >= lock_on, $sformatf("after present dump %0d of the new session", k));
      lock_marker(c, t + longint'($urandom_range(0, LOCK_NSAMP - 1)));
    end

    // A stopped channel gives no record; its next session starts from 0 again
    lock_session(c, 1'b0);
    env.push(env.chan[c].make_marker(t + LOCK_NSAMP));
    wait_idle(0);
    lock_check_records(c);
    lock_session(c, 1'b1);
    t += 2 * LOCK_NSAMP;
    lock_marker(c, t);
    t += LOCK_NSAMP;
    lock_dump(c, t, 1'b1);
    lock_marker(c, t + 1);
  endtask

  // Sine-BOC: a held record keeps the lock time of its marker while its window loses the lock
  task automatic lock_pass_boc(int c);
    boc_plan plan;
    boc_plan plans[$];
    int held_before;
    plan = new(2, 0.2);
    boc_thresholds(plan);
    plan.window = 3;
    plan.wd_limit = 200;

    // Power averages over eight dumps, as recommended; one dump with VE eight times its
    // amplitude lifts the average of VE past P
    plan.avg_shift = 3;
    plan.settle = 8;
    plan.kappa_step = 32;
    plan.ramp_hold = 4;
    plans.push_back(plan);
    load_shapes(plans);

    // Start inside PLI_THR, so that carrier lock arms the channel for sine-BOC lock within a round
    boc_start(c, plan, 48.0, doppler_draw(), 0.0, uniform(-0.04, 0.04), 0.0);
    lock_now[c] = 1'b0;
    lock_last_valid[c] = 1'b0;
    lock_collect(c);
    $display("[%0d] lock time: sine-BOC channel %0d, window %0d", env.cycle, c, plan.window);

    for (int round = 0; round < 4; round++) begin
      // Track to reported lock, with a record now and then
      for (int k = 0; k < 40; k++) begin
        boc_push_drawn(c);
        lock_collect(c);
        lock_follow(c, boc_links[c].epoch);
        if (k % 5 == 4) lock_marker(c, boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1)));
      end
      lock_plan_check(c, 1'b1, $sformatf("after sine-BOC round %0d", round));

      // A side-high dump inside the window clears the record's lock flag, not its lock time
      held_before = lock_held_kept;
      lock_marker(c, boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1)), 1'b1);
      boc_push_drawn(c, 8.0);
      lock_collect(c);
      lock_follow(c, boc_links[c].epoch);
      lock_plan_check(c, 1'b0, "after the side-high dump");
      for (int k = 0; k < plan.window + 4; k++) begin
        boc_push_drawn(c);
        lock_collect(c);
        lock_follow(c, boc_links[c].epoch);
        if (k == plan.window + 2) lock_marker(c, boc_links[c].epoch + 7);
      end
      if (lock_held_kept == held_before)
        env.error("lock time: no held record kept its lock time through a side-high dump");

      // A session event releases the held record early; the new session's records read 0
      lock_marker(c, boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1)));
      boc_push_drawn(c);
      lock_collect(c);
      lock_follow(c, boc_links[c].epoch);
      lock_session(c, 1'b1);
      lock_marker(c, boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1)));
    end

    // Let the last held record go
    for (int k = 0; k < plan.window; k++) begin
      boc_push_drawn(c);
      lock_collect(c);
      lock_follow(c, boc_links[c].epoch);
    end
  endtask

  // lp_lock_time: lock set, lost and set again, clamping, the tag wrap and session events
  task automatic test_lock_time();
    int bpsk_channel;
    int boc_channel;
    boc_prepare();
    bpsk_channel = $urandom_range(0, NUM_CHANNELS / 2 - 1);
    boc_channel = $urandom_range(NUM_CHANNELS / 2, NUM_CHANNELS - 1);
    lock_records = 0;
    lock_zero_unlocked = 0;
    lock_zero_locked = 0;
    lock_grew = 0;
    lock_restarted = 0;
    lock_wrapped = 0;
    lock_below_limit = 0;
    lock_clamped = 0;
    lock_held_kept = 0;

    lock_pass_bpsk(bpsk_channel, 3, 2);
    lock_pass_bpsk(bpsk_channel, 1, 1);
    lock_pass_bpsk(bpsk_channel, $urandom_range(2, 6), $urandom_range(1, 4));
    progress("lock time, BPSK-R");
    lock_pass_boc(boc_channel);
    progress("lock time, sine-BOC");

    wait_idle();
    lock_check_records(bpsk_channel);
    lock_check_records(boc_channel);
    foreach (lock_want[c])
      if (lock_want[c].size() != 0)
        env.error($sformatf("lock time: %0d records of channel %0d never came out", lock_want[c].size(), c));
    $display("%s", $sformatf({"lock time: %0d records; 0 without lock %0d, 0 on the lock dump %0d, ",
                              "grew %0d, restarted %0d, across the wrap %0d, 2^32-2 %0d, clamped %0d, ",
                              "held with the lock cleared %0d"},
                             lock_records, lock_zero_unlocked, lock_zero_locked, lock_grew, lock_restarted,
                             lock_wrapped, lock_below_limit, lock_clamped, lock_held_kept));
    if (lock_zero_unlocked < 6 || lock_zero_locked < 3 || lock_grew < 10 || lock_restarted < 3 ||
        lock_wrapped < 3 || lock_below_limit < 3 || lock_clamped < 12 || lock_held_kept < 4)
      env.error("lock time: a planned case was not reached");
  endtask
