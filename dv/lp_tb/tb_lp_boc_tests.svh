// Sine-BOC tests of the loop-processor testbench

  localparam int BOC_NSAMP = 38400;
  localparam real BOC_POWER = 60.0;

  boc_link  boc_links [MAX_CHANNELS];
  boc_plan  boc_plans [MAX_CHANNELS];
  boc_shape boc_shapes [string];
  string    stimulus_dir;
  int       stimulus_seed;
  bit       boc_open_loop;

  // Outputs seen on the buses of sine-BOC channels
  int boc_steps_seen;
  int boc_side_status_seen;
  int boc_recovery_status_seen;
  int boc_failed_status_seen;
  int boc_records_seen;
  int boc_records_side;
  int boc_records_lock;
  int boc_records_recovery;
  int boc_records_slip;
  int boc_records_mid_kappa;

  function automatic string shape_name(int m, real delta);
    return $sformatf("m%0d_d%0d", m, $rtoi(delta * 10000.0 + 0.5));
  endfunction

  // Write stimulus files with the PCF model; a script that fails fails the test
  task automatic make_stimulus(string args);
    string command;
    int rc;
    stimulus_dir = $sformatf("build/lp_tb/%s_%0d", test_name, stimulus_seed);
    command = $sformatf("python3 dv/lp_tb/pullin/boc_stimulus.py %s --seed %0d%s", stimulus_dir,
                        stimulus_seed, args);
    $display("[%0d] stimulus: %s", env.cycle, command);
    rc = $system(command);
    if (rc != 0) begin
      env.error($sformatf("stimulus script exited with %0d", rc));
      $display("TEST FAILED: %s, no stimulus", test_name);
      $fatal(1, "stimulus");
    end
  endtask

  // Correlation shapes of every M and spacing in use, with extra script arguments
  task automatic load_shapes(boc_plan plans[$], string extra = "");
    string args;
    string names[$];
    string name;
    args = "";
    foreach (plans[i]) begin
      name = shape_name(plans[i].m, plans[i].delta);
      if (name inside {names}) continue;
      names.push_back(name);
      args = {args, $sformatf(" --shape %s:%0d:%0.6f", name, plans[i].m, plans[i].delta)};
    end
    make_stimulus({args, extra});
    foreach (names[i]) begin
      boc_shapes[names[i]] = new();
      if (!boc_shapes[names[i]].load({stimulus_dir, "/", names[i], ".shape"}))
        env.error($sformatf("cannot load shape %s", names[i]));
    end
  endtask

  // Bring a channel up as sine-BOC (or BPSK-R) with its signal at the handover errors
  task automatic boc_start(int c, boc_plan plan, real cn0, real doppler, real tau0, real phase0,
                           real freq_error, boc_shape shape = null);
    lp_chan_stim ch;
    string why;
    ch = env.chan[c];
    why = plan.illegal();
    if (why != "") env.error($sformatf("channel %0d: settings the registers would refuse: %s", c, why));
    plan.apply(ch.bank[0]);
    plan.apply(ch.bank[1]);
    ch.gen = 4'($urandom);
    env.queue_bank(c, ch.gen[0]);
    env.start(c);
    if (shape == null) shape = boc_shapes[shape_name(plan.m, plan.delta)];
    boc_plans[c] = plan;
    boc_links[c] = new(shape, plan.spacing_word(), plan.bpsk ? 1 : plan.m, BOC_NSAMP, BOC_POWER);
    boc_links[c].start(cn0, doppler, tau0, phase0, freq_error,
                       ch.last_sample + longint'($urandom_range(0, 511)));
    ch.last_sample = boc_links[c].epoch;
    ch.last_dump = boc_links[c].epoch;
    ch.started = 1'b1;
  endtask

  // Next dump of a channel with the given noise; side_boost scales VE to fake a side peak
  function automatic void boc_push(int c, real noise[NOISE_PARTS], real side_boost = 1.0);
    real acc[NOISE_PARTS];
    dump_rec_t rec;
    boc_links[c].next_dump(noise, acc);
    acc[2 * CORR_VE] *= side_boost;
    acc[2 * CORR_VE + 1] *= side_boost;
    rec = boc_links[c].make_dump(c, env.chan[c].tag, env.chan[c].gen, acc);
    env.chan[c].last_sample = boc_links[c].epoch;
    env.chan[c].last_dump = boc_links[c].epoch;
    env.push(rec);
  endfunction

  function automatic void boc_push_drawn(int c, real side_boost = 1.0);
    real noise[NOISE_PARTS];
    boc_links[c].shape.draw_noise(boc_links[c].noise_sigma, noise);
    boc_push(c, noise, side_boost);
  endfunction

  // Marker inside the integration that follows the last dump
  function automatic void boc_marker(int c);
    env.push(env.chan[c].make_marker(boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1))));
  endfunction

  // Count what came out for a channel and feed its update back to the signal
  function automatic void boc_take_outputs(int c);
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    while (env.seen_upd[c].size() != 0) begin
      upd = env.seen_upd[c].pop_front();
      if (boc_links[c] != null && !boc_open_loop) boc_links[c].take_update(upd);
      if (upd.code_step != 0) boc_steps_seen++;
    end
    while (env.seen_stat[c].size() != 0) begin
      stat = env.seen_stat[c].pop_front();
      if (stat.side_peak) boc_side_status_seen++;
      if (stat.recovery) boc_recovery_status_seen++;
      if (stat.failed) boc_failed_status_seen++;

      // Check that no lock is reported in recovery
      if (stat.recovery && stat.code_lock)
        env.error($sformatf("channel %0d: status reports code lock in recovery", c));
    end
    while (env.seen_rec[c].size() != 0) begin
      mrec = env.seen_rec[c].pop_front();
      boc_records_seen++;
      if (mrec.flags[FLAG_SIDE_PEAK]) boc_records_side++;
      if (mrec.flags[FLAG_CODE_LOCK]) boc_records_lock++;
      if (mrec.flags[FLAG_RECOVERY]) boc_records_recovery++;
      if (mrec.flags[FLAG_CYCLE_SLIP]) boc_records_slip++;

      // Check that no record in recovery reports lock
      if (mrec.flags[FLAG_RECOVERY] && mrec.flags[FLAG_CODE_LOCK])
        env.error($sformatf("channel %0d: record of sample %0d in recovery reports code lock",
                            c, mrec.sample));
      if (boc_plans[c] != null && mrec.flags[15:8] > boc_plans[c].kappa_pull
          && mrec.flags[15:8] < boc_plans[c].kappa_track)
        boc_records_mid_kappa++;
    end
  endfunction

  // Wait for a round's outputs, then close every channel's loop
  task automatic boc_collect(int channels[$]);
    wait_idle(0);
    foreach (channels[i]) boc_take_outputs(channels[i]);
  endtask

  function automatic void boc_reset_counts();
    boc_steps_seen = 0;
    boc_side_status_seen = 0;
    boc_recovery_status_seen = 0;
    boc_failed_status_seen = 0;
    boc_records_seen = 0;
    boc_records_side = 0;
    boc_records_lock = 0;
    boc_records_recovery = 0;
    boc_records_slip = 0;
    boc_records_mid_kappa = 0;
  endfunction

  function automatic string boc_counts();
    return $sformatf({"updates with a code step %0d, status side peak %0d recovery %0d failed %0d, ",
                      "records %0d (lock %0d, side peak %0d, recovery %0d, slip %0d, ramping kappa %0d)"},
                     boc_steps_seen, boc_side_status_seen, boc_recovery_status_seen,
                     boc_failed_status_seen, boc_records_seen, boc_records_lock, boc_records_side,
                     boc_records_recovery, boc_records_slip, boc_records_mid_kappa);
  endfunction

  function automatic string boc_trigger_counts();
    return $sformatf("recoveries started: wait %0d, lock lost %0d, energy %0d, watchdog %0d; returns %0d, failed sweeps %0d",
                     env.model.triggers[TRIGGER_WAIT], env.model.triggers[TRIGGER_LOST],
                     env.model.triggers[TRIGGER_ENERGY], env.model.triggers[TRIGGER_WATCHDOG],
                     env.model.returns, env.model.sweeps_failed);
  endfunction

  // Common set-up of the sine-BOC tests
  function automatic void boc_prepare();
    stimulus_seed = $urandom_range(1, 1000000);
    env.keep_seen = 1'b1;
    env.follow_updates = 1'b0;
    env.latency_limit = 400;
    boc_open_loop = 1'b0;
    boc_reset_counts();
  endfunction

  // Monitor thresholds that suit a spacing on the main peak at 45 dB-Hz. The watchdog compares
  // average powers, and the main-peak ratio ((M - 1) / M)^2 needs a higher WD_THR from M = 6.
  function automatic void boc_thresholds(boc_plan plan);
    case (plan.m)
      2: begin
        plan.energy_thr = 6;
        plan.wd_thr = 16;
      end
      4: begin
        plan.energy_thr = 1;
        plan.wd_thr = 16;
      end
      6: begin
        plan.energy_thr = 0;
        plan.wd_thr = 20;
      end
      default: begin
        plan.energy_thr = 0;
        plan.wd_thr = 24;
      end
    endcase
  endfunction

  // Monitor settings recommended for 1 ms integrations. The slip threshold depends on the
  // channel type, so set plan.pilot first.
  function automatic void boc_recommended(boc_plan plan);
    bit vevl;
    vevl = VEVL_ENABLE != 0;
    plan.sig_thr = 40;
    plan.avg_shift = vevl ? 3 : 4;
    plan.slip_shift = 2;
    plan.lock_on = 4;
    plan.lock_off = 8;
    plan.pli_thr = 5243;
    plan.window = vevl || plan.bpsk ? 24 : 64;
    plan.settle = 32;
    plan.energy_thr = plan.m == 2 ? (vevl ? 3 : 6) : plan.m == 4 ? 1 : 0;
    plan.wd_thr = 16;
    plan.wd_limit = 8;
    plan.slip_thr = plan.pilot ? 41 : 30;
    plan.dwell = 4;
    plan.max_fail = 3;
    plan.wait_dumps = vevl || plan.bpsk ? 80 : 160;
    plan.lock_hold = 20;
    plan.ramp_hold = 10;
    plan.cn0_floor = vevl || plan.bpsk ? 0 : 38;
    plan.nbw = 4096;
    plan.rec_step = plan.m == 2 ? 12288 : 16384 / plan.m;
    plan.rec_count = (3 * 65536 + plan.rec_step - 1) / plan.rec_step + 1;
  endfunction

  function automatic real doppler_draw();
    return uniform(-4000.0, 4000.0);
  endfunction

  // lp_boc_basic: M = 2, 4 and 12 on the main peak; the kappa ramp runs to its tracking value
  task automatic test_boc_basic();
    int active[$];
    boc_plan plans[$];
    int rounds;
    int not_ramped;
    int ms[3] = '{2, 4, 12};
    real deltas[3] = '{0.2, 0.1, 0.04};
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    boc_prepare();
    for (int i = 0; i < 24; i++) begin
      boc_plan plan;
      plan = new(ms[i % 3], deltas[i % 3]);
      plan.pilot = i % 2 == 0;
      plan.kappa_step = 4 + 4 * (i % 4);
      plan.ramp_hold = 3 + i % 6;
      plan.wait_dumps = 120;
      plan.window = i % 4;
      boc_thresholds(plan);
      plan.fit_sweep();
      plans.push_back(plan);
      active.push_back((i % 8) * CHANNELS_PER_ENGINE + i / 8);
    end
    load_shapes(plans);
    foreach (active[i]) begin
      real w;
      w = pcf_half_width(plans[i].m, 0.0);
      boc_start(active[i], plans[i], 45.0, doppler_draw(), uniform(-0.3, 0.3) * w,
                uniform(-0.5, 0.5), uniform(-3.0, 3.0));
      boc_links[active[i]].data = !plans[i].pilot;
    end
    wait_idle();

    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        int c;
        c = active[i];
        if (boc_links[c].data && k % 4 == 0 && chance(50))
          boc_links[c].data_sign = -boc_links[c].data_sign;
        boc_push_drawn(c);
        if (chance(12)) boc_marker(c);
      end
      boc_collect(active);
      if (k % 50 == 49) progress($sformatf("sine-BOC round %0d: %s", k + 1, boc_counts()));
    end

    // Every channel ends locked at its tracking kappa
    not_ramped = 0;
    foreach (active[i]) begin
      int c;
      c = active[i];
      $display("  channel %2d M %2d code error %8.4f chip, kappa %3d of %3d, lock %0b%0b, cn0 %.1f dB-Hz",
               c, plans[i].m, boc_links[c].tau, env.model.kappa(c), plans[i].kappa_track,
               env.model.code_lock(c), env.model.carrier_lock(c), real'(env.model.cn0(c)) / 256.0);
      if (env.model.kappa(c) != plans[i].kappa_track || !env.model.code_lock(c)) not_ramped++;
    end
    $display("sine-BOC basic: %s; %s", boc_counts(), boc_trigger_counts());
    if (not_ramped != 0)
      env.error($sformatf("sine-BOC basic: %0d channels did not reach their tracking kappa in lock", not_ramped));
    if (boc_records_mid_kappa == 0) env.error("sine-BOC basic: no record carried a kappa on the ramp");
    if (boc_records_lock == 0) env.error("sine-BOC basic: no record carried code lock");
  endtask

  // lp_boc_side_peak: handover on a side peak; the monitor trips, recovery steps to the main peak
  task automatic test_boc_side_peak();
    int active[$];
    boc_plan plans[$];
    int rounds;
    int off_peak;
    int ms[$];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 520;
    boc_prepare();
    env.model.vevl_enable = VEVL_ENABLE != 0;

    // M = 6 relies on the watchdog alone, so a build without VE and VL leaves it out
    for (int i = 0; i < 24; i++) begin
      if (i < 12) ms.push_back(2);
      else if (i < 20 || VEVL_ENABLE == 0) ms.push_back(4);
      else ms.push_back(6);
    end
    foreach (ms[i]) begin
      boc_plan plan;
      plan = new(ms[i], ms[i] == 2 ? 0.2 : 0.1);
      boc_thresholds(plan);
      plan.dwell = 3;
      plan.lock_off = 6;
      plan.window = 3;

      // A long WAIT, set when the watchdog still counted on through a sweep and kept since
      plan.wait_dumps = 200;
      if (plan.m == 6) plan.wd_thr = 18;
      plan.kappa_step = 16;
      plan.ramp_hold = 6;
      plan.wd_limit = (i % 2 == 0 || plan.energy_thr == 0) ? 4 : 255;
      plan.fit_sweep();
      plans.push_back(plan);
      active.push_back((i % 8) * CHANNELS_PER_ENGINE + i / 8);
    end
    load_shapes(plans);
    foreach (active[i]) begin
      boc_start(active[i], plans[i], 50.0, doppler_draw(),
                (i % 4 < 2 ? 1.0 : -1.0) / real'(plans[i].m), uniform(-0.5, 0.5), uniform(-3.0, 3.0));
    end
    wait_idle();

    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        boc_push_drawn(active[i]);
        if (k % 25 == 24) boc_marker(active[i]);
      end
      boc_collect(active);
      if (k % 60 == 59) progress($sformatf("side peak round %0d: %s", k + 1, boc_counts()));
    end

    // Every channel ends on the main peak, locked. Reported lock implies no side-peak flag, so a
    // lock past the main peak's half-width at kappa 0 is an unflagged side-peak lock.
    off_peak = 0;
    foreach (active[i]) begin
      int c;
      real err;
      real window;
      c = active[i];
      err = boc_links[c].tau;
      window = pcf_half_width(plans[i].m, 0.3) / 2.0;
      $display("  channel %2d M %0d start %6.3f chip, end %8.4f chip, kappa %3d, lock %0b, recovery %0b",
               c, plans[i].m, (i % 4 < 2 ? 1.0 : -1.0) / real'(plans[i].m), err,
               env.model.kappa(c), env.model.code_lock(c), env.model.in_recovery(c));
      if (env.model.code_lock(c) && abs_real(err) > pcf_half_width(plans[i].m, 0.0))
        env.error($sformatf("side peak: channel %0d (M = %0d) ends with code lock reported %.4f chip off the main peak",
                            c, plans[i].m, err));
      else if (!env.model.code_lock(c))
        env.miss($sformatf("side peak: channel %0d (M = %0d) ended unlocked", c, plans[i].m));
      else if (abs_real(err) > window)
        env.miss($sformatf("side peak: channel %0d (M = %0d) ended locked %.4f chip off, %.4f allowed", c,
                           plans[i].m, err, window));
      if (!env.model.code_lock(c) || abs_real(err) > window) off_peak++;
    end
    $display("side peak: %s; %s", boc_counts(), boc_trigger_counts());
    $display("side peak: %0d of %0d channels did not end locked on the main peak", off_peak, active.size());
    if (env.model.triggers[TRIGGER_ENERGY] == 0) env.error("side peak: the energy test never tripped");
    if (VEVL_ENABLE != 0 && env.model.triggers[TRIGGER_WATCHDOG] == 0)
      env.error("side peak: the watchdog never tripped");
    if (VEVL_ENABLE == 0 && env.model.triggers[TRIGGER_WATCHDOG] != 0)
      env.error("side peak: the watchdog tripped in a build without VE and VL");
    if (boc_side_status_seen == 0 || boc_records_side == 0)
      env.error("side peak: no side-peak flag in status or records");
    if (boc_recovery_status_seen == 0 || boc_records_recovery == 0)
      env.error("side peak: no recovery in status or records");
    if (boc_steps_seen == 0) env.error("side peak: no update carried a code step");
  endtask

  // lp_boc_recovery_fail: sweeps without signal fail, and recoveries that never lock run out
  task automatic test_boc_recovery_fail();
    int silent[$];
    int unlocked[$];
    int active[$];
    boc_plan plans[$];
    int rounds;
    int still_running;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 320;
    boc_prepare();
    for (int i = 0; i < 16; i++) begin
      boc_plan plan;
      int c;
      c = (i % 8) * CHANNELS_PER_ENGINE + 2 + i / 8;
      if (i < 8) begin
        // No signal: no offset shows presence, MAX_FAIL sweeps fail
        plan = new(2, 0.2);
        boc_thresholds(plan);
        plan.sig_thr = 160;
        plan.wait_dumps = 10;
        plan.dwell = 2;
        plan.max_fail = 2 + i % 3;
        silent.push_back(c);
      end else begin
        // Signal, but an energy test that never passes: recoveries end without lock
        plan = new(4, 0.1);
        boc_thresholds(plan);
        plan.energy_thr = 255;
        plan.wait_dumps = 15;
        plan.dwell = 2;
        plan.max_fail = 2;
        plan.lock_hold = 10;
        unlocked.push_back(c);
      end
      plan.window = 2;
      plan.fit_sweep();
      plans.push_back(plan);
      active.push_back(c);
    end
    load_shapes(plans);
    foreach (active[i]) begin
      boc_start(active[i], plans[i], i < 8 ? -200.0 : 45.0, doppler_draw(),
                i < 8 ? uniform(-1.5, 1.5) : 0.0, uniform(-0.5, 0.5), uniform(-3.0, 3.0));
    end
    wait_idle();

    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        int c;
        c = active[i];
        if (!env.chan[c].running) continue;
        boc_push_drawn(c);
        if (k % 30 == 29) boc_marker(c);
      end
      boc_collect(active);
      if (k % 40 == 39) progress($sformatf("recovery round %0d: %s", k + 1, boc_counts()));
    end

    // A dump of the stopped session is dropped
    wait_idle();
    foreach (active[i]) begin
      int c;
      real zero[NOISE_PARTS];
      c = active[i];
      foreach (zero[k]) zero[k] = 0.0;
      env.push(boc_links[c].make_dump(c, env.chan[c].tag - 8'd1, env.chan[c].gen, zero));
    end
    wait_idle();

    still_running = 0;
    foreach (active[i]) if (env.chan[active[i]].running) still_running++;
    $display("recovery failure: %0d by failed sweeps, %0d by recoveries without lock, %0d channels still running; %s; %s",
             env.model.failures_by_sweeps, env.model.failures_by_relock, still_running,
             boc_counts(), boc_trigger_counts());
    if (env.model.failures_by_sweeps != silent.size())
      env.error($sformatf("recovery failure: %0d of %0d silent channels failed their sweeps",
                          env.model.failures_by_sweeps, silent.size()));
    if (env.model.failures_by_relock != unlocked.size())
      env.error($sformatf("recovery failure: %0d of %0d unlocked channels ran out of recoveries",
                          env.model.failures_by_relock, unlocked.size()));
    if (boc_failed_status_seen != active.size())
      env.error($sformatf("recovery failure: %0d failed status seen, %0d expected",
                          boc_failed_status_seen, active.size()));
    if (boc_records_recovery == 0) env.error("recovery failure: no record flagged recovery");
  endtask

  // lp_boc_release: records wait for WINDOW dumps, or go out early with the side-peak flag
  task automatic test_boc_release();
    int active[$];
    boc_plan plans[$];
    int rounds;
    int step [MAX_CHANNELS];
    int left [MAX_CHANNELS];
    int scenario [MAX_CHANNELS];
    int counts[4];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 400;
    boc_prepare();
    for (int i = 0; i < 16; i++) begin
      boc_plan plan;
      plan = new(2, 0.2);
      boc_thresholds(plan);
      plan.window = 1 + i % 8;
      plan.wd_limit = 200;
      plan.kappa_step = 32;
      plan.ramp_hold = 4;
      plans.push_back(plan);
      active.push_back((i % 8) * CHANNELS_PER_ENGINE + 4 + i / 8);
    end
    load_shapes(plans);
    foreach (active[i]) begin
      boc_start(active[i], plans[i], 45.0, doppler_draw(), 0.0, uniform(-0.5, 0.5), 0.0);
      step[active[i]] = 0;
      scenario[active[i]] = i % 4;
    end
    foreach (counts[i]) counts[i] = 0;
    wait_idle();

    // Scenarios: 0 full window, 1 second marker inside it, 2 a side-high dump inside it,
    // 3 a new session inside it
    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        int c;
        int window;
        real boost;
        c = active[i];
        window = plans[i].window;
        boost = 1.0;
        if (k >= 40) begin
          if (step[c] == 0) begin
            left[c] = scenario[c] == 0 ? window + $urandom_range(0, 2)
                      : scenario[c] == 2 ? window + 1 : $urandom_range(0, window - 1);
          end else if (step[c] == left[c] + 1) begin
            case (scenario[c])
              1: boc_marker(c);
              3: env.start(c);
              default: ;
            endcase
            counts[scenario[c]]++;
            scenario[c] = (scenario[c] + 1) % 4;
            step[c] = -1;
          end
          if (scenario[c] == 2 && step[c] == 1) boost = 4.0;
        end
        boc_push_drawn(c, boost);
        if (k >= 40) begin
          if (step[c] == 0) boc_marker(c);
          step[c]++;
        end
      end
      boc_collect(active);
      if (k % 50 == 49) progress($sformatf("release round %0d: %s", k + 1, boc_counts()));
    end
    wait_idle();
    foreach (active[i]) boc_take_outputs(active[i]);
    $display("release: %0d full windows, %0d second markers, %0d side-high dumps, %0d session events; %s; %0d released after the window, %0d early (%0d before any window dump)",
             counts[0], counts[1], counts[2], counts[3], boc_counts(), env.model.releases_window,
             env.model.releases_early, env.model.releases_before_dump);
    foreach (counts[i])
      if (counts[i] < 10) env.error($sformatf("release: scenario %0d ran only %0d times", i, counts[i]));
    if (env.model.releases_window < 20 || env.model.releases_early < 20)
      env.error("release: too few records released after the window or early");
    if (env.model.releases_before_dump < 5)
      env.error("release: too few records released before any window dump");
    if (boc_records_side == 0 || boc_records_lock == 0)
      env.error("release: records lack the side-peak or the code-lock flag");
  endtask

  // lp_boc_burst: 128 sine-BOC records in one go, accepted one every 16 cycles
  task automatic test_boc_burst();
    int active[$];
    boc_plan plans[$];
    longint start;
    longint bound;
    longint latency;
    int records;
    boc_prepare();
    env.min_dump_gap = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      boc_plan plan;
      plan = new(c % 2 == 0 ? 2 : 4, c % 2 == 0 ? 0.2 : 0.1);
      boc_thresholds(plan);
      plan.window = 1;
      plans.push_back(plan);
      active.push_back(c);
    end
    load_shapes(plans);
    foreach (active[i]) boc_start(active[i], plans[i], 45.0, doppler_draw(), 0.0, uniform(-0.5, 0.5), 0.0);
    wait_idle();

    // Lone latency, then a few rounds to lock
    env.last_output = 0;
    env.first_present = -1;
    boc_push_drawn(0);
    wait_idle(200);
    latency = env.last_output - env.first_present;
    boc_take_outputs(0);
    for (int k = 0; k < 30; k++) begin
      foreach (active[i]) boc_push_drawn(active[i]);
      boc_collect(active);
    end
    $display("[%0d] lone sine-BOC dump latency %0d cycles", env.cycle, latency);

    for (int burst = 0; burst < 4; burst++) begin
      int accepted_before;
      wait_cycles(3000);
      records = 0;
      for (int slot = 0; slot < CHANNELS_PER_ENGINE; slot++) begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          int c;
          c = e * CHANNELS_PER_ENGINE + slot;
          if (burst % 2 == 0) begin
            boc_push_drawn(c);
            boc_marker(c);
          end else begin
            boc_marker(c);
            boc_push_drawn(c);
          end
          records += 2;
        end
      end
      accepted_before = env.accepted;
      env.max_interval = 0;
      env.first_accept = -1;
      env.first_present = -1;
      wait_idle(300);
      start = env.first_present;
      bound = start + 16 * records + latency;
      $display("[%0d] sine-BOC burst %0d: %0d records accepted in %0d cycles, worst interval %0d, last output at +%0d (bound %0d)",
               env.cycle, burst, env.accepted - accepted_before, env.last_accept_any - env.first_accept + 1,
               env.max_interval, env.last_output - start, bound - start);
      if (env.accepted - accepted_before != records)
        env.error($sformatf("sine-BOC burst %0d: %0d of %0d records accepted", burst,
                            env.accepted - accepted_before, records));
      if (env.last_output > bound)
        env.error($sformatf("sine-BOC burst %0d: last output %0d cycles after the burst, bound %0d",
                            burst, env.last_output - start, bound - start));
      if (env.max_interval > env.interval_limit)
        env.error($sformatf("sine-BOC burst %0d: accept interval %0d", burst, env.max_interval));
      foreach (active[i]) boc_take_outputs(active[i]);
    end
    $display("sine-BOC burst: %s", boc_counts());
    if (boc_records_seen < 3 * NUM_CHANNELS) env.error("sine-BOC burst: too few records came out");
  endtask

  // lp_cycle_slip: phase jumps after carrier lock flag cycle slips, for BPSK-R and sine-BOC
  task automatic test_cycle_slip();
    int active[$];
    boc_plan plans[$];
    boc_shape bpsk;
    int rounds;
    int slips_bpsk;
    int slips_boc;
    int jumps;
    int window;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 260;

    // A WINDOW above the marker spacing of 10 dumps makes each marker release a held record
    // early, with the slip evidence of the dumps it has waited for
    if (!$value$plusargs("window=%d", window)) window = 1;
    boc_prepare();
    for (int i = 0; i < 16; i++) begin
      boc_plan plan;
      plan = new(2, i < 8 ? 0.5 : 0.2);
      plan.bpsk = i < 8;
      plan.pilot = i % 2 == 0;
      boc_thresholds(plan);
      plan.slip_shift = 2;
      plan.slip_thr = plan.pilot ? 41 : 30;
      plan.window = window;
      plan.wd_limit = 100;
      plans.push_back(plan);
      active.push_back((i % 8) * CHANNELS_PER_ENGINE + 6 + i / 8);
    end
    load_shapes(plans);
    bpsk = new();
    bpsk.make_bpsk(0.25);
    foreach (active[i]) begin
      boc_start(active[i], plans[i], 45.0, doppler_draw(), 0.0, uniform(-0.2, 0.2), 0.0,
                plans[i].bpsk ? bpsk : null);
      boc_links[active[i]].data = !plans[i].pilot;
    end
    wait_idle();

    slips_bpsk = 0;
    slips_boc = 0;
    jumps = 0;
    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        int c;
        c = active[i];
        if (boc_links[c].data && k % 4 == 0 && chance(50))
          boc_links[c].data_sign = -boc_links[c].data_sign;
        if (k >= 100 && k % 40 == 20) begin
          boc_links[c].phase += 0.3;
          jumps++;
        end
        boc_push_drawn(c);
        if (k % 10 == 5) boc_marker(c);
      end
      wait_idle(0);
      foreach (active[i]) begin
        int c;
        c = active[i];
        for (int j = 0; j < env.seen_rec[c].size(); j++) begin
          if (env.seen_rec[c][j].flags[FLAG_CYCLE_SLIP]) begin
            if (plans[i].bpsk) slips_bpsk++;
            else slips_boc++;
          end
        end
        boc_take_outputs(c);
      end
      if (k % 50 == 49) progress($sformatf("slip round %0d: %s", k + 1, boc_counts()));
    end
    $display("cycle slips: %0d phase jumps, records with the slip flag: BPSK-R %0d, sine-BOC %0d; %s",
             jumps, slips_bpsk, slips_boc, boc_counts());
    if (slips_bpsk == 0 || slips_boc == 0)
      env.error("cycle slips: no slip flag on BPSK-R or on sine-BOC records");
  endtask

  // Any monitor-window, kappa and loop words a host could commit, with extremes
  function automatic void boc_draw_words(lp_bank_cfg bank, boc_plan plan);
    plan.apply(bank);
    bank.kappa_word = {8'h0, 8'($urandom), 8'($urandom), 8'($urandom)};
    bank.sig_thr = 8'($urandom_range(8, 80));
    bank.avg_shift = 4'($urandom_range(0, 6));
    bank.slip_shift = 4'(chance(20) ? $urandom : $urandom_range(0, 3));
    bank.lock_on = 8'($urandom_range(1, 8));
    bank.lock_off = 8'($urandom_range(1, 8));
    bank.mon1_upper = {8'(chance(10) ? $urandom : (1 << bank.avg_shift) + $urandom_range(0, 40)),
                       8'(chance(20) ? $urandom_range(0, 255) : $urandom_range(0, 6)), 16'h0};
    bank.cn0_floor = 8'(chance(20) ? $urandom_range(0, 60) : 0);
    bank.energy_thr = 8'(chance(10) ? $urandom : $urandom_range(0, 12));
    bank.wd_thr = 8'(chance(10) ? $urandom : $urandom_range(8, 32));
    bank.wd_limit = 8'(chance(10) ? $urandom_range(1, 255) : $urandom_range(1, 10));
    bank.slip_thr = 8'($urandom);
    if (chance(15)) bank.nbw = 16'($urandom_range(1024, 16384));
    bank.rec_step = 16'($urandom_range(1, 65535));
    bank.rec_count = 8'($urandom_range(2, 40));
    bank.dwell = 4'($urandom_range(1, 15));
    bank.max_fail = 4'($urandom_range(1, 15));
    bank.wait_dumps = 8'($urandom_range(0, 255));
    bank.lock_hold = 8'($urandom_range(0, 255));
    bank.ramp_hold = 8'($urandom_range(0, 40));
    if (chance(20)) begin
      for (int k = 0; k < NUM_COEF; k++) begin
        bank.track[k] = {11'($urandom), 5'($urandom), 16'($urandom)};
        bank.wide[k] = {11'($urandom), 5'($urandom), 16'($urandom)};
      end
    end
  endfunction

  // lp_boc_random: open-loop sine-BOC dumps with jumps, edge values, sessions and generations
  task automatic test_boc_random();
    int active[$];
    boc_plan plans[$];
    int rounds;
    int ms[6] = '{2, 4, 6, 8, 10, 12};
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 400;
    boc_prepare();
    boc_open_loop = 1'b1;
    for (int i = 0; i < 16; i++) begin
      boc_plan plan;
      plan = new(ms[i % 6], 0.05 + 0.05 * (i % 3));
      while (plan.illegal() != "") plan.delta = plan.delta / 2.0;
      plans.push_back(plan);
      active.push_back((i % 8) * CHANNELS_PER_ENGINE + 7 - i / 8);
    end
    load_shapes(plans);
    foreach (active[i]) begin
      int c;
      c = active[i];
      boc_start(c, plans[i], uniform(20.0, 55.0), doppler_draw(), uniform(-1.5, 1.5),
                uniform(-0.5, 0.5), uniform(-20.0, 20.0));
      boc_draw_words(env.chan[c].bank[0], plans[i]);
      boc_draw_words(env.chan[c].bank[1], plans[i]);
      env.queue_bank(c, env.chan[c].gen[0]);
    end
    env.bubble_percent = 10;
    wait_idle();

    for (int k = 0; k < rounds; k++) begin
      foreach (active[i]) begin
        int c;
        real noise[NOISE_PARTS];
        real acc[NOISE_PARTS];
        dump_rec_t rec;
        c = active[i];

        // Restart a channel that failed or stopped
        if (!env.chan[c].running) begin
          if (chance(20)) env.start(c);
          continue;
        end

        // Wander, jump to side peaks or far off, change the signal level
        boc_links[c].tau += uniform(-0.01, 0.01);
        if (chance(3)) boc_links[c].tau = real'($urandom_range(0, 6) - 3) / real'(plans[i].m)
                                          + uniform(-0.02, 0.02);
        if (chance(2)) boc_links[c].tau = uniform(-1.5, 1.5);
        if (chance(3)) boc_links[c].set_cn0(uniform(15.0, 60.0));
        boc_links[c].shape.draw_noise(boc_links[c].noise_sigma, noise);
        boc_links[c].next_dump(noise, acc);
        if (chance(5)) acc[2 * CORR_VE + $urandom_range(0, 1)] *= uniform(2.0, 8.0);
        rec = boc_links[c].make_dump(c, env.chan[c].tag, env.chan[c].gen, acc);
        env.chan[c].last_sample = boc_links[c].epoch;
        env.chan[c].last_dump = boc_links[c].epoch;

        // Edge values: full scale, zeros, a saturated correlator, odd noise references
        if (chance(4)) begin
          case ($urandom_range(0, 5))
            0: for (int j = 0; j < NUM_CORR; j++)
                 rec.acc[j] = '{re: chance(50) ? ACC_W'(134217727) : ACC_W'(-134217728),
                                im: chance(50) ? ACC_W'(134217727) : ACC_W'(-134217728)};
            1: rec.acc = '0;
            2: begin
              rec.acc[CORR_E1] = '0;
              rec.acc[CORR_E2] = '0;
            end
            3: begin
              int j;
              j = $urandom_range(0, NUM_CORR - 1);
              rec.sat[j] = 1'b1;
              rec.acc[j].re = chance(50) ? ACC_W'(134217727) : ACC_W'(-134217728);
            end
            4: rec.power_ref = POWER_W'($urandom);
            default: rec.power_ref = '0;
          endcase
        end
        env.push(rec);
        if (chance(8)) boc_marker(c);
        if (chance(8)) boc_marker(c);

        // Session events and new generations now and then
        if (chance(1)) begin
          if (chance(50)) env.stop(c);
          else env.start(c);
        end
        if (chance(2)) begin
          bit other;
          other = ~env.chan[c].gen[0];
          boc_draw_words(env.chan[c].bank[other], plans[i]);
          env.queue_bank(c, other);
          env.chan[c].gen = env.chan[c].gen + 4'd1;
        end
      end
      boc_collect(active);
      if (k % 50 == 49) progress($sformatf("random sine-BOC round %0d: %s", k + 1, boc_counts()));
    end
    $display("random sine-BOC: %s; %s; %0d failures", boc_counts(), boc_trigger_counts(),
             env.model.failures_by_sweeps + env.model.failures_by_relock);
    if (env.model.returns == 0 || boc_records_seen == 0)
      env.error("random sine-BOC: no recovery returned or no record came out");
  endtask
