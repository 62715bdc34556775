// Monitor rates of sine-BOC(1,1) on the main peak and on a side peak

  // Pull-in loops with the recommended monitor settings, and overrides from the command line
  function automatic boc_plan monitor_plan(bit pilot);
    boc_plan plan;
    int value;
    plan = pullin_plan();
    plan.pilot = pilot;
    boc_recommended(plan);
    if ($value$plusargs("wd_thr=%d", value)) plan.wd_thr = value;
    if ($value$plusargs("wd_limit=%d", value)) plan.wd_limit = value;
    if ($value$plusargs("energy_thr=%d", value)) plan.energy_thr = value;
    if ($value$plusargs("avg_shift=%d", value)) plan.avg_shift = value;
    if ($value$plusargs("lock_on=%d", value)) plan.lock_on = value;
    if ($value$plusargs("lock_off=%d", value)) plan.lock_off = value;
    if ($value$plusargs("slip_thr=%d", value)) plan.slip_thr = value;
    if ($value$plusargs("slip_shift=%d", value)) plan.slip_shift = value;
    if ($value$plusargs("window=%d", value)) plan.window = value;
    if ($value$plusargs("settle_dumps=%d", value)) plan.settle = value;
    if ($value$plusargs("cn0_floor=%d", value)) plan.cn0_floor = value;
    return plan;
  endfunction

  function automatic int median_of(int values[$]);
    int sorted[$];
    if (values.size() == 0) return -1;
    sorted = values;
    sorted.sort();
    return sorted[sorted.size() / 2];
  endfunction

  function automatic int max_of(int values[$]);
    int top;
    top = -1;
    foreach (values[i]) if (values[i] > top) top = values[i];
    return top;
  endfunction

  function automatic int min_of(int values[$]);
    int low;
    if (values.size() == 0) return -1;
    low = values[0];
    foreach (values[i]) if (values[i] < low) low = values[i];
    return low;
  endfunction

  function automatic real percent(int part, int whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // lp_monitor_rates: false alarms on the main peak (+start_tau=0) or detection on a side peak
  // (+start_tau=0.5, handed over at +Ts on even channels and -Ts on odd ones). Dumps are counted
  // from the end of settling. A marker follows every WINDOW + 1 dumps, so that each record is
  // judged over its whole window.
  task automatic test_monitor_rates();
    boc_plan plans[2];
    boc_plan shape_plans[$];
    int channels[$];
    real cn0;
    real start_tau;
    int dumps;
    int settle;
    int min_on_peak;
    real max_flagged;
    int marker_period;
    bit side_run;
    real tau_at_marker [MAX_CHANNELS][longint unsigned];
    int after_settle;
    int flagged_after_settle;
    int records_off_peak;
    int records_off_peak_locked;
    real tau_now [MAX_CHANNELS];
    real unwrapped [MAX_CHANNELS];
    real phase_before [MAX_CHANNELS];
    int slip_reference [MAX_CHANNELS];
    int recoveries_before [MAX_CHANNELS];
    int first_flag [MAX_CHANNELS];
    int first_recovery [MAX_CHANNELS];
    int first_lock [MAX_CHANNELS];
    int flagged_by_channel [MAX_CHANNELS];
    int main_by_channel [MAX_CHANNELS];
    bit side_lock_seen [MAX_CHANNELS];

    // Main-peak counts after the settling dumps, pilot [0] and data [1]
    int main_dumps [2];
    int side_flags [2];
    int watchdog_flags [2];
    int energy_flags [2];
    int floor_flags [2];
    int withheld [2];
    int in_recovery [2];
    int carrier_dumps [2];
    int records [2];
    int records_side [2];
    int records_unlocked [2];
    int records_slip [2];
    int true_slips [2];
    int starts_after_settle [2];

    // Whole-run counts
    int starts_total [2];
    int starts_by_trigger [TRIGGER_WATCHDOG + 1];
    int never_locked;
    int idled;
    int side_locked_dumps;
    int side_locked_channels;
    int side_dumps_flagged;
    int side_dumps;
    int end_on_main;
    int flag_delays[$];
    int recovery_delays[$];
    int flagged_counts[$];
    int lock_delays[$];

    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 40.0;
    if (!$value$plusargs("start_tau=%f", start_tau)) start_tau = 0.0;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 400;
    if (!$value$plusargs("min_on_peak=%d", min_on_peak)) min_on_peak = 0;
    if (!$value$plusargs("max_flagged=%f", max_flagged)) max_flagged = -1.0;
    side_run = start_tau != 0.0;
    boc_prepare();
    env.model.vevl_enable = VEVL_ENABLE != 0;
    plans[0] = monitor_plan(1'b1);
    plans[1] = monitor_plan(1'b0);
    if (!$value$plusargs("settle=%d", settle)) settle = plans[0].settle;
    if (!$value$plusargs("marker_period=%d", marker_period)) marker_period = plans[0].window + 1;
    shape_plans.push_back(plans[0]);
    load_shapes(shape_plans);
    $display("%s", $sformatf({"monitor rates: sine-BOC(1,1) at %.1f dB-Hz, T 1 ms, handover error ",
              "%.3f chip, %0d dumps (counted from dump %0d), a marker every %0d dumps, %s; SIG_THR %0d, AVG_SHIFT %0d, ",
              "SLIP_SHIFT %0d, LOCK_ON %0d, LOCK_OFF %0d, WINDOW %0d, SETTLE %0d, ENERGY_THR %0d, WD_THR %0d, ",
              "WD_LIMIT %0d, SLIP_THR %0d and %0d, WAIT %0d, LOCK_HOLD %0d, CN0_FLOOR %0d, sweep %0d x %0d"},
             cn0, start_tau, dumps, settle + 1, marker_period,
             VEVL_ENABLE != 0 ? "VE and VL built" : "no VE and VL", plans[0].sig_thr,
             plans[0].avg_shift, plans[0].slip_shift, plans[0].lock_on, plans[0].lock_off,
             plans[0].window, plans[0].settle, plans[0].energy_thr, plans[0].wd_thr,
             plans[0].wd_limit, plans[0].slip_thr, plans[1].slip_thr, plans[0].wait_dumps,
             plans[0].lock_hold, plans[0].cn0_floor, plans[0].rec_count, plans[0].rec_step));

    // Clear the counts
    foreach (main_dumps[p]) begin
      main_dumps[p] = 0;
      side_flags[p] = 0;
      watchdog_flags[p] = 0;
      energy_flags[p] = 0;
      floor_flags[p] = 0;
      withheld[p] = 0;
      in_recovery[p] = 0;
      carrier_dumps[p] = 0;
      records[p] = 0;
      records_side[p] = 0;
      records_unlocked[p] = 0;
      records_slip[p] = 0;
      true_slips[p] = 0;
      starts_after_settle[p] = 0;
      starts_total[p] = 0;
    end
    foreach (starts_by_trigger[t]) starts_by_trigger[t] = 0;
    never_locked = 0;
    idled = 0;
    side_locked_dumps = 0;
    side_locked_channels = 0;
    side_dumps_flagged = 0;
    side_dumps = 0;
    end_on_main = 0;
    after_settle = 0;
    flagged_after_settle = 0;
    records_off_peak = 0;
    records_off_peak_locked = 0;

    // Start every channel, pilots on even channels and data channels on odd ones
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      real tau0;
      tau0 = c % 2 == 0 ? start_tau : -start_tau;
      channels.push_back(c);
      boc_start(c, plans[c % 2], cn0, doppler_draw(), tau0, uniform(-0.25, 0.25), uniform(-3.0, 3.0));
      boc_links[c].data = c % 2 == 1;
      unwrapped[c] = boc_links[c].phase;
      phase_before[c] = boc_links[c].phase;
      slip_reference[c] = 0;
      recoveries_before[c] = 0;
      first_flag[c] = -1;
      first_recovery[c] = -1;
      first_lock[c] = -1;
      flagged_by_channel[c] = 0;
      main_by_channel[c] = 0;
      side_lock_seen[c] = 1'b0;
    end
    wait_idle();

    for (int k = 0; k < dumps; k++) begin
      // Next dump of every running channel, and a marker in each integration
      foreach (channels[i]) begin
        int c;
        real step;
        c = channels[i];
        if (!env.chan[c].running) continue;
        if (boc_links[c].data && k % 20 == 0 && chance(50))
          boc_links[c].data_sign = -boc_links[c].data_sign;
        boc_push_drawn(c);
        tau_now[c] = boc_links[c].tau;
        step = boc_links[c].phase - phase_before[c];
        step -= $floor(step + 0.5);
        unwrapped[c] += step;
        phase_before[c] = boc_links[c].phase;
        if (k % marker_period == marker_period - 1) begin
          longint unsigned sample;
          sample = boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1));
          tau_at_marker[c][sample] = boc_links[c].tau;
          env.push(env.chan[c].make_marker(sample));
        end
      end
      wait_idle(0);

      // Judge each channel's status, records and recovery starts against the true errors
      foreach (channels[i]) begin
        int c;
        int p;
        int lap;
        real period;
        bit on_main;
        nco_upd_t upd;
        lp_status_t stat;
        meas_rec_t mrec;
        c = channels[i];
        p = c % 2;
        on_main = abs_real(tau_now[c]) < 0.05;
        period = p == 0 ? 1.0 : 0.5;
        lap = $rtoi($floor(unwrapped[c] / period + 0.5));
        if (k == settle) slip_reference[c] = lap;
        else if (k > settle && lap != slip_reference[c]) begin
          true_slips[p]++;
          slip_reference[c] = lap;
        end

        while (env.seen_upd[c].size() != 0) begin
          upd = env.seen_upd[c].pop_front();
          boc_links[c].take_update(upd);
        end
        while (env.seen_stat[c].size() != 0) begin
          stat = env.seen_stat[c].pop_front();
          if (c == env.trace_channel)
            $display("%s", $sformatf({"channel %0d dump %0d: code error %.4f chip, carrier phase %.3f ",
                                      "cycle, lock %0b%0b, side peak %0b, recovery %0b"},
                     c, k, tau_now[c], unwrapped[c], stat.code_lock, stat.carrier_lock, stat.side_peak,
                     stat.recovery));
          if (stat.side_peak && first_flag[c] < 0) first_flag[c] = k;
          if (stat.code_lock && first_lock[c] < 0) first_lock[c] = k;
          if (stat.recovery && first_recovery[c] < 0) first_recovery[c] = k;
          if (stat.failed) idled++;

          // A lock reported away from the main peak breaks the requirement whatever the settings
          if (abs_real(tau_now[c]) > 0.25) begin
            side_dumps++;
            if (stat.side_peak || stat.recovery || !stat.code_lock) side_dumps_flagged++;
            if (stat.code_lock) begin
              side_lock_seen[c] = 1'b1;
              side_locked_dumps++;
              env.error($sformatf("channel %0d reports code lock at dump %0d with code error %.3f chip",
                                  c, k, tau_now[c]));
            end
          end
          if (k >= settle) begin
            after_settle++;
            if (stat.side_peak) flagged_after_settle++;
          end
          if (k >= settle && on_main) begin
            main_dumps[p]++;
            main_by_channel[c]++;
            if (stat.side_peak) begin
              side_flags[p]++;
              flagged_by_channel[c]++;

              // Which test left the flag, read from the model after the channel's only dump of the round
              if (!env.model.chan[c].watchdog.clean) watchdog_flags[p]++;
              if (!env.model.chan[c].energy_test.clean) energy_flags[p]++;
              if (env.model.chan[c].cn0 < {8'(plans[p].cn0_floor), 8'h00}) floor_flags[p]++;
            end
            if (!stat.code_lock) withheld[p]++;
            if (stat.recovery) in_recovery[p]++;
            if (stat.carrier_lock) carrier_dumps[p]++;
          end
        end
        while (env.seen_rec[c].size() != 0) begin
          real tau_then;
          mrec = env.seen_rec[c].pop_front();

          // A record taken off the main peak must not report code lock without the side-peak flag
          if (!tau_at_marker[c].exists(mrec.sample)) begin
            env.error($sformatf("channel %0d: record of sample %0d matches no marker", c, mrec.sample));
            continue;
          end
          tau_then = tau_at_marker[c][mrec.sample];
          tau_at_marker[c].delete(mrec.sample);
          if (abs_real(tau_then) > 0.25) begin
            records_off_peak++;
            if (mrec.flags[FLAG_CODE_LOCK] && !mrec.flags[FLAG_SIDE_PEAK]) begin
              records_off_peak_locked++;
              env.error($sformatf("channel %0d: record of sample %0d reports code lock without the side-peak flag at code error %.3f chip",
                                  c, mrec.sample, tau_then));
            end
          end
          if (k < settle + 1 || !on_main) continue;
          records[p]++;
          if (mrec.flags[FLAG_SIDE_PEAK]) records_side[p]++;
          if (!mrec.flags[FLAG_CODE_LOCK]) records_unlocked[p]++;
          if (mrec.flags[FLAG_CYCLE_SLIP]) records_slip[p]++;
        end

        // Recovery starts of this dump
        if (env.model.recoveries(c) != recoveries_before[c]) begin
          starts_total[p] += env.model.recoveries(c) - recoveries_before[c];
          if (k >= settle) starts_after_settle[p] += env.model.recoveries(c) - recoveries_before[c];
          recoveries_before[c] = env.model.recoveries(c);
        end
      end
      if (k % 100 == 99) progress($sformatf("monitor rates dump %0d", k + 1));
    end

    // Per channel summaries
    foreach (channels[i]) begin
      int c;
      c = channels[i];
      if (env.model.recoveries(c) != 0 && !side_run)
        $display("channel %0d (%s): %s", c, c % 2 == 0 ? "pilot" : "data", env.model.recovery_string(c));
      foreach (starts_by_trigger[t]) starts_by_trigger[t] += env.model.chan[c].session_triggers[t];
      if (side_lock_seen[c]) side_locked_channels++;
      if (first_lock[c] < 0) never_locked++;
      else lock_delays.push_back(first_lock[c] + 1);
      if (first_flag[c] >= 0) flag_delays.push_back(first_flag[c] + 1);
      if (first_recovery[c] >= 0) recovery_delays.push_back(first_recovery[c] + 1);
      if (main_by_channel[c] >= 50) flagged_counts.push_back(flagged_by_channel[c]);
      if (env.chan[c].running && abs_real(boc_links[c].tau) < 0.05) end_on_main++;
    end

    if (!side_run) begin
      for (int p = 0; p < 2; p++) begin
        $display("%s", $sformatf({"monitor rates main %s: cn0 %.1f, %0d main-peak dumps after %0d: ",
                  "side-peak flag %0d (%.2f%%; watchdog %0d, energy %0d, C/N0 floor %0d), code lock withheld %0d (%.2f%%), in recovery %0d (%.2f%%); records %0d: side peak %0d ",
                  "(%.2f%%), no code lock %0d (%.2f%%), cycle slip %0d over %0d carrier-locked dumps ",
                  "(%.2f per 1000), true slips %0d; recoveries started %0d (%0d after dump %0d)"},
                 p == 0 ? "pilot" : "data", cn0, main_dumps[p], settle, side_flags[p],
                 percent(side_flags[p], main_dumps[p]), watchdog_flags[p], energy_flags[p],
                 floor_flags[p], withheld[p],
                 percent(withheld[p], main_dumps[p]),
                 in_recovery[p], percent(in_recovery[p], main_dumps[p]), records[p], records_side[p],
                 percent(records_side[p], records[p]), records_unlocked[p],
                 percent(records_unlocked[p], records[p]), records_slip[p], carrier_dumps[p],
                 carrier_dumps[p] == 0 ? 0.0 : 1000.0 * real'(records_slip[p]) / real'(carrier_dumps[p]),
                 true_slips[p], starts_total[p], starts_after_settle[p], settle));
      end
      $display("%s", $sformatf({"monitor rates main: cn0 %.1f, flagged dumps a channel min %0d median %0d ",
                "max %0d of about %0d; recoveries by trigger wait %0d, lock lost %0d, energy %0d, watchdog %0d; channels that never ",
                "reported code lock %0d, idled %0d, on the main peak at the end %0d of %0d; code lock ",
                "reported more than 0.25 chip off on %0d dumps (%0d channels); first reported lock at dump ",
                "min %0d median %0d max %0d"},
               cn0, min_of(flagged_counts), median_of(flagged_counts), max_of(flagged_counts),
               dumps - settle, starts_by_trigger[TRIGGER_WAIT], starts_by_trigger[TRIGGER_LOST],
               starts_by_trigger[TRIGGER_ENERGY], starts_by_trigger[TRIGGER_WATCHDOG], never_locked,
               idled, end_on_main, NUM_CHANNELS, side_locked_dumps, side_locked_channels,
               min_of(lock_delays), median_of(lock_delays), max_of(lock_delays)));

      // Flagged dumps of every channel after settling, against the target
      $display("%s", $sformatf({"monitor main: cn0 %.1f, flagged %0d of %0d dumps after settling: %.3f%% (at most %.2f%%); ",
                                "recoveries started %0d, channels idled %0d (none allowed)"},
                               cn0, flagged_after_settle, after_settle,
                               percent(flagged_after_settle, after_settle), max_flagged,
                               starts_total[0] + starts_total[1], idled));
      if (max_flagged >= 0.0) begin
        if (after_settle == 0)
          env.error("main peak: no dump after settling");
        else if (percent(flagged_after_settle, after_settle) > max_flagged)
          env.miss($sformatf("main peak: %.3f%% of dumps after settling flagged, at most %.2f%% allowed",
                             percent(flagged_after_settle, after_settle), max_flagged));
        if (starts_total[0] + starts_total[1] != 0)
          env.miss($sformatf("main peak: %0d recoveries started", starts_total[0] + starts_total[1]));
        if (idled != 0) env.miss($sformatf("main peak: %0d idle status words", idled));
      end

      // Share of channels that must end on the main peak (98 is the pull-in target at 40 dB-Hz)
      if (end_on_main * 100 < min_on_peak * NUM_CHANNELS)
        env.miss($sformatf("main peak: %0d of %0d channels end on the main peak, %0d%% required",
                           end_on_main, NUM_CHANNELS, min_on_peak));
    end else begin
      $display("%s", $sformatf({"monitor rates side: cn0 %.1f, handover at +/-%.3f chip: first side-peak ",
                "flag at dump min %0d median %0d max %0d (%0d channels); recovery started at dump min %0d median %0d ",
                "max %0d (%0d channels); dumps off the main peak %0d, flagged or unlocked %0d, code lock ",
                "reported on %0d of them (%0d channels); recoveries by trigger wait %0d, lock lost %0d, ",
                "energy %0d, watchdog %0d; idled %0d; on the main peak at the end %0d of %0d"},
               cn0, start_tau, min_of(flag_delays), median_of(flag_delays), max_of(flag_delays),
               flag_delays.size(), min_of(recovery_delays), median_of(recovery_delays),
               max_of(recovery_delays), recovery_delays.size(), side_dumps, side_dumps_flagged,
               side_locked_dumps, side_locked_channels, starts_by_trigger[TRIGGER_WAIT],
               starts_by_trigger[TRIGGER_LOST], starts_by_trigger[TRIGGER_ENERGY],
               starts_by_trigger[TRIGGER_WATCHDOG], idled, end_on_main, NUM_CHANNELS));
      $display("%s", $sformatf({"monitor side: cn0 %.1f, records taken more than 0.25 chip off %0d, with code lock ",
                                "and no side-peak flag %0d (none allowed); on the main peak at the end %0d of %0d: ",
                                "%.1f%% (at least %0d%%)"},
                               cn0, records_off_peak, records_off_peak_locked, end_on_main, NUM_CHANNELS,
                               percent(end_on_main, NUM_CHANNELS), min_on_peak));
      if (recovery_delays.size() != NUM_CHANNELS)
        env.error($sformatf("side peak: %0d of %0d channels started no recovery",
                            NUM_CHANNELS - recovery_delays.size(), NUM_CHANNELS));
      if (end_on_main * 100 < min_on_peak * NUM_CHANNELS)
        env.miss($sformatf("side peak: %0d of %0d channels end on the main peak, %0d%% required",
                           end_on_main, NUM_CHANNELS, min_on_peak));
    end
  endtask

  // lp_slip_rates: cycle-slip flags of BPSK-R(1) and sine-BOC(1,1), pilot and data channels, at the
  // recommended settings. With +step=0 the carrier has no step, a marker follows every dump and
  // WINDOW is 0, so each record carries the flag of exactly one dump, and the flagged share of
  // the dumps after +settle is measured against +max_rate. With a step, every channel starts a
  // new session every 250 dumps and takes a carrier step of +step cycle at a random dump from
  // 150 to 224 of it, once its loops have settled, and the first record after the step must
  // carry the flag.
  task automatic test_slip_rates();
    boc_plan plans[4];
    boc_plan shape_plans[$];
    boc_shape bpsk;
    string names[4] = '{"sine-BOC pilot", "sine-BOC data", "BPSK-R pilot", "BPSK-R data"};
    real cn0;
    real step;
    real max_rate;
    int dumps;
    int settle;
    int marker_period;
    int counted [4];
    int flagged [4];
    int events [4];
    int carrier_locked [4];
    bit flagged_before [MAX_CHANNELS];
    int trials [4];
    int trials_flagged [4];
    int trials_judged [4];
    int step_at [MAX_CHANNELS];
    longint unsigned covering [MAX_CHANNELS][$];
    bit step_pending [MAX_CHANNELS];
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 35.0;
    if (!$value$plusargs("step=%f", step)) step = 0.0;
    if (!$value$plusargs("max_rate=%f", max_rate)) max_rate = 1.0e-4;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 1100;
    if (!$value$plusargs("settle=%d", settle)) settle = 100;
    boc_prepare();
    env.model.vevl_enable = VEVL_ENABLE != 0;

    // Plans by category: c % 4 is sine-BOC pilot, sine-BOC data, BPSK-R pilot, BPSK-R data
    for (int p = 0; p < 4; p++) begin
      if (p < 2) plans[p] = pullin_plan();
      else plans[p] = new(2, 0.5);
      plans[p].bpsk = p >= 2;
      plans[p].pilot = p % 2 == 0;
      boc_recommended(plans[p]);
      if (step == 0.0) plans[p].window = 0;
    end
    marker_period = step == 0.0 ? 1 : plans[0].window + 1;
    shape_plans.push_back(plans[0]);
    load_shapes(shape_plans);
    bpsk = new();
    bpsk.make_bpsk(0.25);
    $display("%s", $sformatf({"slip rates: %.1f dB-Hz, T 1 ms, %0d dumps, carrier step %.2f cycle, a marker every %0d dumps; ",
                              "AVG_SHIFT %0d, SLIP_SHIFT %0d, SLIP_THR %0d pilot and %0d data, PLI_THR %0d, WINDOW %0d"},
                             cn0, dumps, step, marker_period, plans[0].avg_shift, plans[0].slip_shift,
                             plans[0].slip_thr, plans[1].slip_thr, plans[0].pli_thr, plans[0].window));
    foreach (counted[p]) begin
      counted[p] = 0;
      flagged[p] = 0;
      events[p] = 0;
      carrier_locked[p] = 0;
      trials[p] = 0;
      trials_flagged[p] = 0;
      trials_judged[p] = 0;
    end
    for (int k = 0; k < dumps; k++) begin
      // A new session of every channel at the start, and before each trial of the step
      if (k == 0 || (step != 0.0 && k % 250 == 0)) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          boc_start(c, plans[c % 4], cn0, doppler_draw(), 0.0, uniform(-0.25, 0.25), uniform(-3.0, 3.0),
                    c % 4 >= 2 ? bpsk : null);
          boc_links[c].data = c % 2 == 1;
          step_at[c] = -1;
          step_pending[c] = 1'b0;
          flagged_before[c] = 1'b0;
        end
        wait_idle();
      end

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!env.chan[c].running) continue;
        if (boc_links[c].data && k % 20 == 0 && chance(50))
          boc_links[c].data_sign = -boc_links[c].data_sign;

        // Carrier step at a random dump from 150 to 224 of the session
        if (step != 0.0 && k % 250 == 150) step_at[c] = k + $urandom_range(0, 74);
        if (step != 0.0 && k == step_at[c]) begin
          boc_links[c].phase += step;
          trials[c % 4]++;
          step_pending[c] = 1'b1;
        end
        boc_push_drawn(c);
        if (k % marker_period == marker_period - 1) begin
          longint unsigned sample;
          sample = boc_links[c].epoch + longint'($urandom_range(0, BOC_NSAMP - 1));
          if (step_pending[c]) begin
            covering[c].push_back(sample);
            step_pending[c] = 1'b0;
          end
          env.push(env.chan[c].make_marker(sample));
        end
      end
      wait_idle(0);

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int p;
        p = c % 4;
        while (env.seen_upd[c].size() != 0) boc_links[c].take_update(env.seen_upd[c].pop_front());
        while (env.seen_stat[c].size() != 0) begin
          lp_status_t stat;
          stat = env.seen_stat[c].pop_front();
          if (k >= settle && stat.carrier_lock) carrier_locked[p]++;
        end
        while (env.seen_rec[c].size() != 0) begin
          meas_rec_t mrec;
          mrec = env.seen_rec[c].pop_front();
          if (step == 0.0) begin
            if (k < settle) continue;
            counted[p]++;
            if (mrec.flags[FLAG_CYCLE_SLIP]) begin
              flagged[p]++;
              if (!flagged_before[c]) events[p]++;
            end
            flagged_before[c] = mrec.flags[FLAG_CYCLE_SLIP];
          end else if (covering[c].size() != 0 && mrec.sample == covering[c][0]) begin
            void'(covering[c].pop_front());
            trials_judged[p]++;
            if (mrec.flags[FLAG_CYCLE_SLIP]) trials_flagged[p]++;
            else env.miss($sformatf("channel %0d (%s): record of sample %0d after a carrier step of %.2f cycle at dump %0d has no cycle-slip flag",
                                    c, names[p], mrec.sample, step, step_at[c]));
          end
        end
      end
      if (k % 100 == 99) progress($sformatf("slip rates dump %0d", k + 1));
    end

    // Figures by category
    for (int p = 0; p < 4; p++) begin
      if (step == 0.0) begin
        $display("%s", $sformatf({"slip rates %s: %.1f dB-Hz, %0d of %0d dumps after dump %0d flagged: %.2e ",
                                  "(at most %.1e), in %0d runs of flagged dumps, carrier lock on %0d of them"},
                                 names[p], cn0, flagged[p], counted[p], settle, counted[p] == 0 ? 0.0
                                 : real'(flagged[p]) / real'(counted[p]), max_rate, events[p],
                                 carrier_locked[p]));
        if (counted[p] == 0)
          env.error($sformatf("slip rates %s: no dump counted", names[p]));
        else if (real'(flagged[p]) > max_rate * real'(counted[p]))
          env.miss($sformatf("slip rates %s: %0d flagged dumps in %0d, above %.1e", names[p], flagged[p],
                             counted[p], max_rate));
      end else begin
        $display("%s", $sformatf("slip steps %s: %.1f dB-Hz, %0d steps of %.2f cycle, %0d judged, %0d flagged in the record that covers them",
                                 names[p], cn0, trials[p], step, trials_judged[p], trials_flagged[p]));
        if (trials[p] == 0 || trials_judged[p] != trials[p])
          env.error($sformatf("slip steps %s: %0d of %0d steps judged", names[p], trials_judged[p], trials[p]));
      end
    end
  endtask
