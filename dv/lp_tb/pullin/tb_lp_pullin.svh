// Pull-in and accuracy runs of the loop processor

  // Trials written by the stimulus script
  typedef struct {
    int  seed;
    real tau;
    real phase;
    real freq_error;
    real doppler;
  } boc_trial_t;

  task automatic read_trials(string name, output boc_trial_t trials[$]);
    int fd;
    int count;
    int index;
    string word;
    boc_trial_t trial;
    trials.delete();
    fd = $fopen({stimulus_dir, "/", name, ".trials"}, "r");
    if (fd == 0 || $fscanf(fd, "%s %d", word, count) != 2 || word != "trials") begin
      env.error($sformatf("cannot read the trials of %s", name));
      return;
    end
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d %f %f %f %f", index, trial.seed, trial.tau, trial.phase,
                  trial.freq_error, trial.doppler) != 6) begin
        env.error($sformatf("trials of %s end at %0d of %0d", name, i, count));
        break;
      end
      trials.push_back(trial);
    end
    $fclose(fd);
  endtask

  function automatic real noise_sigma();
    return $sqrt(real'(BOC_NSAMP) * BOC_POWER * TABLE_POWER);
  endfunction

  // Sine-BOC(1,1) pull-in: Delta 0.2 chip, kappa 0 to 0.3 (77 / 256), T = 1 ms. The wide DLL
  // is first order, so that noise before the first lock cannot wind up its integrator. The
  // monitor settings were chosen when the watchdog still counted through a sweep, with its
  // threshold well above noise and a long WAIT; they are kept as they were.
  function automatic boc_plan pullin_plan();
    boc_plan plan;
    plan = new(2, 0.2);
    plan.kappa_pull = 0;
    plan.kappa_track = 77;
    plan.kappa_step = 8;
    plan.ramp_hold = 10;
    plan.pll_bandwidth = 15.0;
    plan.fll_bandwidth_wide = 0.0;
    plan.dll_bandwidth_wide = 4.0;
    plan.dll_order_wide = 1;
    plan.dll_bandwidth_track = 2.0;
    plan.sig_thr = 40;
    plan.avg_shift = 3;
    plan.lock_on = 4;
    plan.lock_off = 8;
    plan.energy_thr = 4;
    plan.wd_thr = 24;
    plan.wd_limit = 8;
    plan.settle = 8;
    plan.wait_dumps = 80;
    plan.lock_hold = 20;
    plan.dwell = 4;
    plan.max_fail = 3;
    plan.fit_sweep();
    return plan;
  endfunction

  // The same loops with the recommended monitor settings
  function automatic boc_plan pullin_recommended_plan();
    boc_plan plan;
    plan = pullin_plan();
    boc_recommended(plan);
    return plan;
  endfunction

  task automatic test_pullin();
    run_pullin(pullin_plan(), "pull-in");
  endtask

  task automatic test_pullin_recommended();
    run_pullin(pullin_recommended_plan(), "pull-in with the recommended monitor settings");
  endtask

  // lp_pullin: seeded trials of handover code errors within 1.5 chips, 64 at a time
  task automatic run_pullin(boc_plan plan, string label);
    boc_plan plans[$];
    boc_trial_t trials[$];
    boc_noise_file noise;
    int trial_count;
    int dumps;
    int file_trials;
    int file_dumps;
    int hits;
    int misses;
    int recovered;
    real tau_max;
    if (!$value$plusargs("trials=%d", trial_count)) trial_count = 500;
    if (!$value$plusargs("tau_max=%f", tau_max)) tau_max = 1.5;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 500;
    boc_prepare();
    plans.push_back(plan);
    load_shapes(plans, $sformatf(" --trials pullin:%0d:%.3f:5:4000 --noise pullin:pullin:2:0.2:%0d:%.3f",
                                 trial_count, tau_max, dumps, noise_sigma()));
    read_trials("pullin", trials);
    noise = new();
    if (!noise.open({stimulus_dir, "/pullin.noise"}, file_trials, file_dumps)
        || file_trials != trial_count || file_dumps != dumps || trials.size() != trial_count) begin
      env.error("pull-in: stimulus files do not match the run");
      return;
    end
    $display("%s: SIG_THR %0d, AVG_SHIFT %0d, SLIP_SHIFT %0d, LOCK_ON %0d, LOCK_OFF %0d, PLI_THR %0d, WINDOW %0d, SETTLE %0d, ENERGY_THR %0d, WD_THR %0d, WD_LIMIT %0d, SLIP_THR %0d, DWELL %0d, MAX_FAIL %0d, WAIT %0d, LOCK_HOLD %0d, RAMP_HOLD %0d, CN0_FLOOR %0d, NBW %0d",
             label, plan.sig_thr, plan.avg_shift, plan.slip_shift, plan.lock_on, plan.lock_off,
             plan.pli_thr, plan.window, plan.settle, plan.energy_thr, plan.wd_thr, plan.wd_limit,
             plan.slip_thr, plan.dwell, plan.max_fail, plan.wait_dumps, plan.lock_hold,
             plan.ramp_hold, plan.cn0_floor, plan.nbw);
    $display("pull-in: %0d trials of %0d ms, sine-BOC(1,1) at 40 dB-Hz, Delta 0.2 chip, kappa %0d to %0d / 256, sweep step %0d / 65536 chip over %0d offsets",
             trial_count, dumps, plan.kappa_pull, plan.kappa_track, plan.rec_step, plan.rec_count);

    hits = 0;
    misses = 0;
    recovered = 0;
    for (int first = 0; first < trial_count; first += NUM_CHANNELS) begin
      int batch[$];
      real row[NOISE_PARTS];
      for (int i = 0; i < NUM_CHANNELS && first + i < trial_count; i++) begin
        boc_trial_t trial;
        trial = trials[first + i];
        batch.push_back(i);
        boc_start(i, plan, 40.0, trial.doppler, trial.tau, trial.phase, trial.freq_error);
      end
      wait_idle();

      // Closed loop: the updates of each round set the errors of the next
      for (int k = 0; k < dumps; k++) begin
        foreach (batch[i]) begin
          if (!noise.next(row)) begin
            env.error("pull-in: noise file ended early");
            return;
          end
          if (env.chan[batch[i]].running) boc_push(batch[i], row);
        end
        boc_collect(batch);
      end

      // Score the batch: the main peak within 0.05 chip, on a running channel
      foreach (batch[i]) begin
        int c;
        boc_trial_t trial;
        c = batch[i];
        trial = trials[first + i];
        if (env.model.recoveries(c) != 0) recovered++;
        if (env.chan[c].running && abs_real(boc_links[c].tau) < 0.05) begin
          hits++;
        end else begin
          misses++;
          $display("  miss: trial %0d seed %0d initial error %7.3f chip, final error %8.4f chip, %s, kappa %0d, lock %0b, recovery %0b, %s",
                   first + i, trial.seed, trial.tau, boc_links[c].tau,
                   env.chan[c].running ? "running" : "recovery failed", env.model.kappa(c),
                   env.model.code_lock(c), env.model.in_recovery(c),
                   env.model.recovery_string(c));
        end
        if (env.chan[c].running) env.stop(c);
      end
      wait_idle();
      progress($sformatf("pull-in trials %0d to %0d: %0d on the main peak so far; %s", first,
                         first + batch.size() - 1, hits, boc_trigger_counts()));
    end
    noise.close();
    $display("pull-in: %0d of %0d trials started a recovery", recovered, trial_count);
    $display("pull-in: %0d of %0d trials on the main peak within 0.05 chip after %0d ms: %.1f%% (required 98%%)",
             hits, trial_count, dumps, 100.0 * real'(hits) / real'(trial_count));
    if (hits * 100 < 98 * trial_count)
      env.error($sformatf("pull-in: %0d misses in %0d trials", misses, trial_count));
  endtask

  // Accuracy settings: one coefficient set for both, so the reference needs no monitor
  function automatic boc_plan accuracy_plan(int m, real delta, int kappa);
    boc_plan plan;
    plan = new(m, delta);
    plan.kappa_pull = kappa;
    plan.kappa_track = kappa;
    plan.kappa_step = 0;
    plan.pll_bandwidth = 15.0;
    plan.fll_bandwidth_wide = 0.0;
    plan.dll_bandwidth_wide = 2.0;
    plan.dll_bandwidth_track = 2.0;
    plan.sig_thr = 24;
    plan.avg_shift = 4;
    plan.lock_on = 4;
    plan.lock_off = 50;
    plan.pli_thr = 8000;
    plan.energy_thr = m == 2 ? 3 : 1;
    plan.wd_thr = 24;
    plan.wd_limit = 100;
    plan.settle = 16;
    plan.wait_dumps = 255;
    plan.lock_hold = 0;
    plan.ramp_hold = 255;
    plan.max_fail = 15;
    plan.fit_sweep();
    return plan;
  endfunction

  // lp_accuracy: code-error deviation of the loops against double precision on the same noise
  task automatic test_accuracy();
    int ms[2] = '{2, 4};
    real deltas[2] = '{0.2, 0.05};
    int kappas[2] = '{0, 77};
    real cn0s[2] = '{35.0, 45.0};
    int dumps;
    int settle;
    int worse;
    int recoveries;
    boc_plan plans[$];
    boc_trial_t trials[2][$];
    string extra;
    // The rate words truncate, so let the code loop absorb that bias (about four time constants) first
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 2500;
    if (!$value$plusargs("settle=%d", settle)) settle = 1500;
    boc_prepare();
    extra = "";
    foreach (ms[s]) begin
      plans.push_back(accuracy_plan(ms[s], deltas[s], 0));
      extra = {extra, $sformatf(" --trials accuracy%0d:%0d:0:0:4000 --noise accuracy%0d:accuracy%0d:%0d:%0.6f:%0d:%.3f",
                                ms[s], NUM_CHANNELS, ms[s], ms[s], ms[s], deltas[s], dumps, noise_sigma())};
    end
    load_shapes(plans, extra);
    foreach (ms[s]) read_trials($sformatf("accuracy%0d", ms[s]), trials[s]);
    worse = 0;
    recoveries = 0;

    foreach (ms[s]) foreach (kappas[j]) foreach (cn0s[n]) begin
      boc_plan plan;
      boc_noise_file noise;
      boc_link reference_link [MAX_CHANNELS];
      boc_float_loop reference [MAX_CHANNELS];
      int channels[$];
      int file_trials;
      int file_dumps;
      int started_before;
      int recovery_before;
      real sum_fixed;
      real square_fixed;
      real sum_float;
      real square_float;
      real square_difference;
      real count;
      real sd_fixed;
      real sd_float;
      real ratio;
      real row[NOISE_PARTS];
      real acc[NOISE_PARTS];
      plan = accuracy_plan(ms[s], deltas[s], kappas[j]);
      noise = new();
      if (!noise.open({stimulus_dir, $sformatf("/accuracy%0d.noise", ms[s])}, file_trials, file_dumps)
          || file_trials != NUM_CHANNELS || file_dumps != dumps) begin
        env.error("accuracy: stimulus files do not match the run");
        return;
      end

      // The same start for the block's loops and the reference
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        channels.push_back(c);
        boc_start(c, plan, cn0s[n], trials[s][c].doppler, 0.0, trials[s][c].phase, 0.0);
        reference_link[c] = new(boc_links[c].shape, plan.spacing_word(), plan.m, BOC_NSAMP, BOC_POWER);
        reference_link[c].start(cn0s[n], trials[s][c].doppler, 0.0, trials[s][c].phase, 0.0,
                                boc_links[c].epoch);
        reference[c] = new(env.chan[c].bank[env.chan[c].gen[0]], kappas[j]);
        for (int k = 0; k < NUM_COEF; k++)
          if (env.chan[c].bank[0].wide[k] != env.chan[c].bank[0].track[k])
            env.error("accuracy: the two coefficient sets differ");
      end
      wait_idle();
      started_before = env.model.triggers[TRIGGER_WAIT] + env.model.triggers[TRIGGER_LOST]
                       + env.model.triggers[TRIGGER_ENERGY] + env.model.triggers[TRIGGER_WATCHDOG];
      recovery_before = boc_recovery_status_seen;

      sum_fixed = 0.0;
      square_fixed = 0.0;
      sum_float = 0.0;
      square_float = 0.0;
      square_difference = 0.0;
      count = 0.0;
      for (int k = 0; k < dumps; k++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          real code_rate;
          real carrier_rate;
          if (!noise.next(row)) begin
            env.error("accuracy: noise file ended early");
            return;
          end
          boc_push(c, row);
          reference_link[c].next_dump(row, acc);
          reference[c].update(acc, real'(reference_link[c].carrier_word), code_rate, carrier_rate);
          reference_link[c].take_real(code_rate, carrier_rate);
        end
        boc_collect(channels);
        if (k >= settle) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            sum_fixed += boc_links[c].tau;
            square_fixed += boc_links[c].tau * boc_links[c].tau;
            sum_float += reference_link[c].tau;
            square_float += reference_link[c].tau * reference_link[c].tau;
            square_difference += (boc_links[c].tau - reference_link[c].tau)
                                 * (boc_links[c].tau - reference_link[c].tau);
            count += 1.0;
          end
        end
      end
      noise.close();
      sd_fixed = $sqrt((square_fixed - sum_fixed * sum_fixed / count) / (count - 1.0));
      sd_float = $sqrt((square_float - sum_float * sum_float / count) / (count - 1.0));
      ratio = sd_fixed / sd_float;
      $display("accuracy: M %0d Delta %.2f chip kappa %.2f (%0d / 256) %.0f dB-Hz: code error sd %.5f chip in the block, %.5f chip in double precision, ratio %.3f (at most 1.1); rms difference %.5f chip",
               plan.m, plan.delta, real'(kappas[j]) / 256.0, kappas[j], cn0s[n], sd_fixed, sd_float, ratio,
               $sqrt(square_difference / count));
      if (!(ratio <= 1.1)) worse++;
      if (env.model.triggers[TRIGGER_WAIT] + env.model.triggers[TRIGGER_LOST]
          + env.model.triggers[TRIGGER_ENERGY] + env.model.triggers[TRIGGER_WATCHDOG] != started_before
          || boc_recovery_status_seen != recovery_before) begin
        recoveries++;
        $display("accuracy: a recovery started in this run (%s)", boc_trigger_counts());
      end
      for (int c = 0; c < NUM_CHANNELS; c++) env.stop(c);
      wait_idle();
    end
    if (worse != 0) env.error($sformatf("accuracy: %0d of 8 ratios above 1.1", worse));
    if (recoveries != 0) env.error($sformatf("accuracy: recovery started in %0d of 8 runs", recoveries));
  endtask
