// Loop-order and vehicle-dynamics tests

localparam real CARRIER_L5 = 1176.45e6;
localparam real TWO_POW_56 = 72057594037927936.0;

// Loop state of one channel after one dump, from the model
typedef struct {
  longint sample;
  bit     track;
  bit     carrier_lock;
  real    dll_cps;
  real    residual_cps;
  real    w1_hz;
  real    w2_hz_s;
  bit     side_peak;
  bit     watchdog;
  bit     energy;
} loop_state_t;

// Designed loops tracking one signal: a pilot and a data channel handed over with
// errors, the wide set until carrier lock and then the track set
class spt_test_loop_dyn extends spt_test_boc;
  // Signal: m = 0 for BPSK-R
  int unsigned m;
  int unsigned n;
  real         chip_rate;
  real         carrier_hz;
  int unsigned epoch;
  int unsigned integ_epochs;
  real         filter_hz;
  real         half_spacing;
  int unsigned cn0_low;
  int unsigned cn0_high;
  int unsigned kappa_step;
  // Dumps to set code and carrier lock (MON0.LOCK_ON)
  int unsigned lock_on;

  // Handover errors
  int          doppler_err_max;
  int          code_err_max;

  // Loops
  loop_bw_t    wide;
  loop_bw_t    track;

  // Dynamics: Doppler rate from the start, and after step_time seconds
  bit          dynamics;
  real         ramp_hz_s;
  real         ramp_after_hz_s;
  real         step_time;
  real         time_scale;

  int unsigned run_blocks;
  // Code lock and no side-peak flag asked of every record after lock, as well as carrier lock
  bit          strict_lock;
  spt_chan     chans[$];
  loop_state_t states[NUM_CHANNELS][$];

  function new(spt_env env, string name);
    super.new(env, name);
    integ_epochs = 1;
    kappa_step = 8;
    lock_on = 4;
    doppler_err_max = 40;
    code_err_max = 150;
    dynamics = 1'b0;
    time_scale = 1.0;
    carrier_hz = CARRIER_L1;
    strict_lock = 1'b1;
  endfunction

  // Short test codes at high C/N0, the signals of the existing tracking tests
  function void short_signal(string kind);
    case (kind)
      "bpsk1": set_signal(0, 1, 63, 4.0e6, 0.25, 6400, 6600);
      // The 4 MHz filter flattens the peak, and the wide DLL takes about seven
      // dumps to bring a handover error of 0.15 chip within 0.05. At 73 dB-Hz
      // four dumps each of code and carrier lock come sooner, so eight each
      // hold the switch to the narrow track DLL until the pull-in is done.
      "bpsk10": begin
        set_signal(0, 10, 511, 4.0e6, 0.45, 7300, 7500);
        carrier_hz = CARRIER_L5;
        lock_on = 8;
      end
      "boc11": begin
        set_signal(1, 1, 63, 4.0e6, 0.1, 6500, 6700);
        code_err_max = 120;
      end

      // Handover inside the narrow PCF main peak, as a sweep of M = 12 takes hundreds of dumps
      "boc61": begin
        set_signal(6, 1, 63, 20.0e6, 1.0 / 32.0, 7000, 7200);
        integ_epochs = 2;
        code_err_max = 25;
      end
      "boc105": begin
        set_signal(10, 5, 255, 0.0, 0.05, 6700, 6900);
        code_err_max = 60;
      end
      default: $fatal(1, "unknown signal %s", kind);
    endcase
  endfunction

  // One code period an integration of 1 ms divided by scale, at 40 dB-Hz
  function void dynamics_signal(string kind, real scale);
    int unsigned chips;
    case (kind)
      "bpsk1": set_signal(0, 1, 0, 4.0e6, 0.25, 4000, 4000);
      "bpsk10": begin
        set_signal(0, 10, 0, 4.0e6, 0.45, 4000, 4000);
        carrier_hz = CARRIER_L5;
      end
      "boc11": set_signal(1, 1, 0, 4.0e6, 0.1, 4000, 4000);
      default: $fatal(1, "unknown signal %s", kind);
    endcase
    chips = int'($floor(chip_rate * 1.0e-3 / scale + 0.5));
    epoch = chips;

    // Integrate several code periods when asked (+INTEG_EPOCHS). BPSK-R(10)
    // through the 4 MHz filter has C/N0 T of only 3.7 at 1 ms, where single
    // dumps pass the slip threshold on noise, so a user of such a channel
    // integrates 2 ms, which doubles C/N0 T and cuts that rate to about 3e-4.
    if (!$value$plusargs("INTEG_EPOCHS=%d", integ_epochs)) integ_epochs = 1;
    time_scale = scale == 1.0 ? 1.0 : 1.0e-3 / (real'(chips) / chip_rate);

    // Raise C/N0 with the time scale, so that C/N0 times T, and the noise in a
    // loop of the same Bn T, match 40 dB-Hz at 1 ms
    cn0_low = 4000 + int'(1000.0 * $log10(time_scale));
    cn0_high = cn0_low;
    kappa_step = 26;

    // Eight dumps to set a lock, so that the switch to the track set comes
    // after about one time constant of the wide PLL (17 ms at 45 Hz). A
    // switch with the frequency error of the handover not yet settled leaves
    // the track PLL a transient of up to 0.1 cycle, as seen at four.
    lock_on = 8;
    doppler_err_max = int'(15.0 * time_scale);
    code_err_max = 30;
    strict_lock = 1'b0;
  endfunction

  function void set_signal(int unsigned m, int unsigned rate_factor, int unsigned epoch, real filter_hz,
                           real half_spacing, int unsigned cn0_low, int unsigned cn0_high);
    this.m = m;
    this.n = m == 0 ? rate_factor : (m == 10 ? 5 : 1);
    this.chip_rate = real'(m == 0 ? rate_factor : this.n) * CHIP_RATE_1;
    this.epoch = epoch;
    this.filter_hz = filter_hz;
    this.half_spacing = half_spacing;
    this.cn0_low = cn0_low;
    this.cn0_high = cn0_high;
  endfunction

  // Ramp of rate Hz/s at L1 from the start, reversed at step_time; scaled by the
  // carrier for L5, and by time_scale squared for a shorter integration
  function void set_ramp(real rate_l1, real after_l1, real step_time_1ms);
    real carrier_scale;
    carrier_scale = carrier_hz / CARRIER_L1;
    dynamics = 1'b1;
    ramp_hz_s = rate_l1 * carrier_scale * time_scale * time_scale;
    ramp_after_hz_s = after_l1 * carrier_scale * time_scale * time_scale;
    step_time = step_time_1ms / time_scale;

    // Same run without dynamics, to tell the ramp's share from the noise's
    if ($test$plusargs("NO_RAMP")) begin
      ramp_hz_s = 0.0;
      ramp_after_hz_s = 0.0;
    end
  endfunction

  // Bandwidths from BnT products of the integration. Pull-in uses a second-order
  // PLL with a first-order FLL and a first-order DLL, tracking a third-order PLL
  // and an aided second-order DLL. The wide set leaves w2 and the DLL state
  // alone: they are kept across the switch to the track set, and a charge taken
  // there during pull-in drains only at the track set's slower rate.
  function void short_loops();
    real t;
    t = real'(epoch * integ_epochs) / chip_rate;
    wide = loop_bw(2, 0.05 / t, 1, 0.02 / t, 1, 0.05 / t);
    track = loop_bw(3, 0.025 / t, 0, 0.0, 2, 0.01 / t);

    // Same orders in both sets, which shows the charge carried across the switch
    if ($test$plusargs("WIDE_INTEGRATORS")) wide = loop_bw(3, 0.05 / t, 2, 0.02 / t, 2, 0.05 / t);
  endfunction

  // Bandwidths of a receiver at 1 ms, times the time scale.
  //
  // The third-order track PLL starts from w2 = 0 at carrier lock, while the
  // truth already ramps at 50 Hz/s, and then meets the slope step of 100 Hz/s.
  // Both act as steps in the ramp, and the phase error they leave scales with
  // 1 / Bn^2. At 25 Hz it reached 0.09 cycle against the PLI threshold of 0.08,
  // so the track PLL is 45 Hz (Bn T 0.045). A dump-level simulation of these
  // loops and of the PLI rule at 40 dB-Hz lost carrier lock in 0.1 to 0.2% of
  // channels at 45 Hz, against 8 to 10% at 25 Hz. Its thermal jitter is 0.011
  // cycle. The wide PLL has the same bandwidth, so the switch adds no step in
  // bandwidth. The same simulation gave the wide FLL no influence between 10
  // and 20 Hz at this PLL, and 15 Hz is used.
  //
  // The DLLs are carrier aided, so they see no dynamics. BPSK-R(10) through the
  // 4 MHz filter keeps 0.375 of its prompt amplitude, and its discriminator
  // slope is 0.22 per chip against 1.8 unfiltered. The floating-point model
  // gives it 0.6 chip a dump of code noise at 40 dB-Hz, against 0.09 for
  // BPSK-R(1), and no bias, since the filtered peak is symmetric. The 10 Hz and
  // 2 Hz loops of the other signals would let it wander 0.07 chip, so both of
  // its DLLs are 0.5 Hz, which leaves about 0.02 chip at the end of a run.
  function void dynamics_loops();
    real wide_dll, track_dll;
    wide_dll = 10.0;
    track_dll = 2.0;
    if (m == 0 && n == 10) begin
      wide_dll = 0.5;
      track_dll = 0.5;
    end
    wide = scale_bw(loop_bw(2, 45.0, 1, 15.0, 1, wide_dll), time_scale);
    track = scale_bw(loop_bw(3, 45.0, 0, 0.0, 2, track_dll), time_scale);
  endfunction

  function string signal_str();
    if (m == 0) return $sformatf("BPSK-R(%0d)", n);
    return $sformatf("BOC(%0d,%0d)", m, n);
  endfunction

  // Channel with designed loops and the recommended monitor
  function spt_chan loop_channel(int unsigned c, bit pilot);
    spt_chan_scn scn;
    spt_chan ch;
    scn = new();
    if (!scn.randomize() with {
          pilot == local::pilot;
          code_err_mchip inside {[-code_err_max:code_err_max]};
          doppler_err_hz inside {[-doppler_err_max:doppler_err_max]};
          mp_on == 0;
        })
      $fatal(1, "scenario randomization failed");
    scn.cn0_cdb = $urandom_range(cn0_low, cn0_high);
    scn.fast_code = chip_rate > 5.0e6;
    ch = code_channel(c, scn, epoch, epoch, chip_rate, pilot ? 0 : scn.sec_len, integ_epochs, gains_wide(),
                      gains_track());
    if (m != 0) begin
      ch.set_boc(m, n, half_spacing, gains_wide(), gains_track());
      ch.cfg[CH_KAPPA / 4][23:16] = 8'(kappa_step);
    end
    ch.sig.carrier_freq = carrier_hz;
    ch.cfg[CH_AID / 4] = 32'(ch.aid_scale(chip_rate / carrier_hz));
    if (dynamics) begin
      ch.sig.doppler_rate = ramp_hz_s;
      ch.sig.rate_step_on = 1'b1;
      ch.sig.rate_step_time = step_time;
      ch.sig.doppler_rate_after = ramp_after_hz_s;
    end
    // Monitor as recommended for 1 ms, but for LOCK_ON. Carrier lock, and with
    // it the switch to the track set, follows LOCK_ON phase-good dumps. The
    // slip test averages the phase error over about four dumps (SLIP_SHIFT 2)
    // against 0.160 cycle for a pilot and 0.109 cycle for a data channel.
    // BPSK-R(10) through 4 MHz reaches the loop processor with C/N0 T of 3.7,
    // close to the 3.2 of 35 dB-Hz for which those thresholds are set.
    recommended_monitor(ch);
    ch.cfg[CH_MON0 / 4][23:16] = 8'(lock_on);
    design_coefs(ch, CH_COEF_TRACK / 4, track, m != 0 ? ch.slope_track : ch.slope);
    design_coefs(ch, CH_COEF_WIDE / 4, wide, m != 0 ? ch.slope_wide : ch.slope);
    return ch;
  endfunction

  // Loop state of each channel after each of its dumps, with the code rate the
  // DLL must supply beyond the nominal rate and the aiding
  task watch_loops();
    int unsigned seen[NUM_CHANNELS];
    foreach (seen[c]) seen[c] = 0;
    forever begin
      @(posedge env.vif.clk);
      foreach (chans[k]) begin
        int unsigned c;
        c = chans[k].channel;
        while (env.sb.seen_upds[c].size() > seen[c]) begin
          nco_upd_t u;
          loop_state_t s;
          spt_lp_model_pkg::spt_lp_chan lp;
          real t, truth_cps, nominal_cps, aid_cps;
          longint aid;
          u = env.sb.seen_upds[c][seen[c]];
          seen[c]++;
          if (u.code_step != 0) continue;
          lp = env.model.lp.chan[c];
          s.sample = longint'(u.apply_block) * BLOCK_SAMPLES;
          s.carrier_lock = lp.carrier_lock;
          s.track = lp.carrier_lock;
          t = chans[k].integ_samples / SAMPLE_RATE;
          s.dll_cps = real'(lp.dll) / TWO_POW_56 * SAMPLE_RATE;
          s.w1_hz = real'(lp.w1) / TWO_POW_56 * SAMPLE_RATE;
          s.w2_hz_s = real'(lp.w2) / TWO_POW_56 * SAMPLE_RATE / t;
          aid = (longint'(u.carrier_rate) * longint'(chans[k].cfg[CH_AID / 4][23:0])) >>> 24;
          aid_cps = real'(aid) / TWO_POW_32 * SAMPLE_RATE;
          nominal_cps = real'(chans[k].cfg[CH_CODE_NOMINAL / 4]) / TWO_POW_32 * SAMPLE_RATE;
          truth_cps = chans[k].sig.chip_rate *
                      (1.0 + chans[k].sig.doppler_at(real'(s.sample)) / chans[k].sig.carrier_freq);
          s.residual_cps = truth_cps - nominal_cps - aid_cps;
          s.side_peak = lp.side_peak;
          s.watchdog = !lp.watchdog.clean;
          s.energy = !lp.energy_test.clean;
          states[c].push_back(s);
        end
      end
    end
  endtask

  // Carrier phase of a record against the truth: NCO cycles since handover minus
  // the true phase, continuous while no cycle slips
  function real phase_offset(spt_chan ch, meas_rec_t r);
    return real'(r.carrier_cycles) + real'(r.carrier_phase) / TWO_POW_32 - ch.sig.carrier_phase(real'(sample_of(r.sample)));
  endfunction

  virtual task run();
    int unsigned channels[2];
    channels = '{1, 6};
    reset_dut();
    env.synth.set_filter(filter_hz);
    note($sformatf("%s %s, %s, carrier %0.2f MHz", signal_str(), dynamics ? "dynamics" : "loop orders",
                   env.synth.filter_str(), carrier_hz / 1.0e6));
    foreach (channels[k]) begin
      spt_chan ch;
      ch = loop_channel(channels[k], k == 0);
      note($sformatf("channel %0d %s %s code %0d, %0d epochs an integration (%0.3f ms), doppler %0d Hz err %0d Hz, code err %0.3f chip, %0.1f dB-Hz, AID %0d",
                     ch.channel, signal_str(), ch.scn.pilot ? "pilot" : "data", ch.code_len, ch.integ_epochs,
                     ch.integ_samples / SAMPLE_RATE * 1.0e3, ch.scn.doppler_hz, ch.scn.doppler_err_hz,
                     real'(ch.scn.code_err_mchip) / 1000.0, real'(ch.scn.cn0_cdb) / 100.0,
                     ch.cfg[CH_AID / 4][23:0]));
      setup_channel(ch);
      if (m != 0) env.sb.truth[ch.channel] = ch;
      chans.push_back(ch);
    end
    note($sformatf("wide set: %s (BnT PLL %0.4f):%s", bw_str(wide), wide.pll_bw * chans[0].integ_samples / SAMPLE_RATE,
                   coef_str(chans[0], CH_COEF_WIDE / 4)));
    note($sformatf("track set: %s (BnT PLL %0.4f, DLL %0.4f):%s", bw_str(track),
                   track.pll_bw * chans[0].integ_samples / SAMPLE_RATE,
                   track.dll_bw * chans[0].integ_samples / SAMPLE_RATE, coef_str(chans[0], CH_COEF_TRACK / 4)));
    if (dynamics)
      note($sformatf("Doppler ramp %0.2f Hz/s, %0.2f Hz/s from %0.2f ms (%s)", ramp_hz_s, ramp_after_hz_s,
                     step_time * 1.0e3,
                     time_scale == 1.0 ? "literal" :
                     $sformatf("time-scaled by %0.3f: integration 1 ms / %0.3f, ramp times %0.2f, bandwidths times %0.3f and C/N0 %0.2f dB up, so that the stress and the noise a loop update sees match the literal ramp at 1 ms and 40 dB-Hz",
                               time_scale, time_scale, time_scale * time_scale, time_scale,
                               10.0 * $log10(time_scale))));
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, meas_period_for(chans[0]));
    env.start_intake();
    fork
      watch_loops();
    join_none
    for (int b = 0; b < int'(run_blocks); b += 500) begin
      env.wait_blocks(run_blocks - b < 500 ? run_blocks - b : 500);
      foreach (chans[k]) begin
        int unsigned c;
        c = chans[k].channel;
        if (env.sb.seen_rec[c].size() == 0) continue;
        note($sformatf("block %0d: channel %0d %0d records, last flags %04h code error %0.4f chip", env.model.fill_block(),
                       c, env.sb.seen_rec[c].size(), env.sb.seen_rec[c][$].flags,
                       chans[k].code_error(env.sb.seen_rec[c][$])));
      end
    end
    env.drain();
    read_channel_state('{channels[0], channels[1]});
    foreach (chans[k]) begin
      trace_errors(chans[k]);
      report_loops(chans[k]);
      check_track(chans[k]);
    end
    if (m != 0) report_peak();
  endtask

  // Integrator excursions: the DLL state against the rate it must supply, and
  // the carrier states, before and after carrier lock
  function void report_loops(spt_chan ch);
    int unsigned c;
    real worst_pull, worst_lock, worst_w2;
    longint at_pull, at_lock;
    int lock_index;
    string trace;
    c = ch.channel;
    worst_pull = 0.0;
    worst_lock = 0.0;
    worst_w2 = 0.0;
    at_pull = 0;
    at_lock = 0;
    lock_index = -1;
    trace = "";
    for (int k = 0; k < states[c].size(); k++) begin
      loop_state_t s;
      real excess;
      s = states[c][k];
      excess = s.dll_cps - s.residual_cps;
      if (excess < 0.0) excess = -excess;
      if (lock_index < 0 && s.carrier_lock) lock_index = k;
      if (lock_index < 0) begin
        if (excess > worst_pull) begin
          worst_pull = excess;
          at_pull = s.sample;
        end
      end else begin
        if (excess > worst_lock) begin
          worst_lock = excess;
          at_lock = s.sample;
        end
      end
      if (k % 4 == 0 || k + 1 == states[c].size())
        trace = {trace, $sformatf(" %0d:%0.3f/%0.3f/%0.1f/%0.1f%s", s.sample / BLOCK_SAMPLES, s.dll_cps, s.residual_cps,
                                  s.w1_hz, s.w2_hz_s, s.carrier_lock ? "L" : "")};
    end
    note($sformatf("channel %0d loop states every 4th dump (block:dll/needed chip/s, w1 Hz, w2 Hz/s):%s", c, trace));
    if (ch.boc_m != 0 && lock_index >= 0) begin
      int unsigned flagged, watchdog, energy;
      flagged = 0;
      watchdog = 0;
      energy = 0;
      for (int k = lock_index; k < states[c].size(); k++) begin
        if (states[c][k].side_peak) flagged++;
        if (states[c][k].watchdog) watchdog++;
        if (states[c][k].energy) energy++;
      end
      note($sformatf("channel %0d: of %0d dumps from carrier lock on, %0d set the side-peak flag, %0d with the watchdog count above 0 and %0d with the energy test not clean",
                     c, states[c].size() - lock_index, flagged, watchdog, energy));
    end
    note($sformatf("channel %0d: %0d dumps, carrier lock from dump %0d; DLL state off the needed rate by at most %0.4f chip/s before lock (block %0d) and %0.4f chip/s after (block %0d)",
                   c, states[c].size(), lock_index, worst_pull, at_pull / BLOCK_SAMPLES, worst_lock,
                   at_lock / BLOCK_SAMPLES));
    if (states[c].size() > 0)
      note($sformatf("channel %0d at the end: DLL %0.4f chip/s, needed %0.4f chip/s, w1 %0.2f Hz, w2 %0.3f Hz/s, true Doppler %0.2f Hz and rate %0.3f Hz/s",
                     c, states[c][$].dll_cps, states[c][$].residual_cps, states[c][$].w1_hz, states[c][$].w2_hz_s,
                     ch.sig.doppler_at(real'(states[c][$].sample)),
                     (ch.sig.doppler_at(real'(states[c][$].sample + 1000)) -
                      ch.sig.doppler_at(real'(states[c][$].sample))) * SAMPLE_RATE / 1000.0));
  endfunction

  // Lock held from the first locked record on, no slip, code error within 0.05 chip,
  // and the phase error against the truth
  function void check_track(spt_chan ch);
    int unsigned c, n, slips_flagged, slips_true, ramp_count, code_drops, side_flags;
    int first;
    real period, reference, sum, sum_sq, worst_code, ramp_sum, ramp_sum_sq;
    string trace;
    c = ch.channel;
    n = env.sb.seen_rec[c].size();
    first = -1;
    for (int k = 0; k < int'(n); k++) begin
      meas_rec_t r;
      r = env.sb.seen_rec[c][k];
      if (r.flags[FLAG_CODE_LOCK] && r.flags[FLAG_CARRIER_LOCK] && !r.flags[FLAG_SIDE_PEAK]) begin
        first = k;
        break;
      end
    end
    check(first >= 0 && first <= int'(n) / 2,
          $sformatf("channel %0d: code and carrier lock from record %0d of %0d", c, first, n));
    if (first < 0) return;

    // Costas loops may settle half a cycle off
    period = ch.scn.pilot ? 1.0 : 0.5;
    reference = phase_offset(ch, env.sb.seen_rec[c][first]);
    reference = period * $floor(reference / period + 0.5);
    slips_flagged = 0;
    slips_true = 0;
    sum = 0.0;
    sum_sq = 0.0;
    ramp_sum = 0.0;
    ramp_sum_sq = 0.0;
    ramp_count = 0;
    code_drops = 0;
    side_flags = 0;
    worst_code = 0.0;
    trace = "";
    for (int k = first; k < int'(n); k++) begin
      meas_rec_t r;
      real error, code;
      r = env.sb.seen_rec[c][k];
      check(r.flags[FLAG_CARRIER_LOCK] && !r.flags[FLAG_RECOVERY] &&
            (!strict_lock || (r.flags[FLAG_CODE_LOCK] && !r.flags[FLAG_SIDE_PEAK])),
            $sformatf("channel %0d record %0d at %0d: flags %04h after lock", c, k, sample_of(r.sample), r.flags));
      if (!r.flags[FLAG_CODE_LOCK]) code_drops++;
      if (r.flags[FLAG_SIDE_PEAK]) side_flags++;
      if (k > first && r.flags[FLAG_CYCLE_SLIP]) slips_flagged++;
      error = phase_offset(ch, r) - reference;
      trace = {trace, $sformatf(" %0.3f%s", error, r.flags[FLAG_CARRIER_LOCK] ? "" : "u")};
      if (error >= 0.5 * period || error < -0.5 * period) slips_true++;
      sum += error;
      sum_sq += error * error;
      if (dynamics && real'(sample_of(r.sample)) / SAMPLE_RATE > step_time) begin
        ramp_sum += error;
        ramp_sum_sq += error * error;
        ramp_count++;
      end
      code = ch.code_error(r);
      if (code < 0.0) code = -code;
      if (code > worst_code) worst_code = code;
      check(code < 0.05, $sformatf("channel %0d record %0d at %0d: code error %0.4f chip after lock", c, k,
                                   sample_of(r.sample), ch.code_error(r)));
    end
    note($sformatf("channel %0d phase errors from lock, cycles (u: carrier lock not reported):%s", c, trace));
    check(slips_flagged == 0, $sformatf("channel %0d: %0d records flag a cycle slip after lock", c, slips_flagged));
    check(slips_true == 0, $sformatf("channel %0d: %0d records half a period or more off the locked phase", c,
                                     slips_true));
    begin
      real count, mean, deviation;
      count = real'(int'(n) - first);
      mean = sum / count;
      deviation = $sqrt(sum_sq / count - mean * mean);
      note($sformatf("channel %0d: lock from record %0d of %0d; worst code error after lock %0.4f chip; phase error %s mean %0.4f cycle, deviation %0.4f cycle; %0d slips flagged, %0d against the truth; %0d records without code lock and %0d with the side-peak flag",
                     c, first, n, worst_code, dynamics ? "over the ramp from lock" : "after lock", mean, deviation,
                     slips_flagged, slips_true, code_drops, side_flags));
      if (ramp_count > 1) begin
        mean = ramp_sum / real'(ramp_count);
        deviation = $sqrt(ramp_sum_sq / real'(ramp_count) - mean * mean);
        note($sformatf("channel %0d: phase error over the ramp after its step (%0d records) mean %0.4f cycle, deviation %0.4f cycle",
                       c, ramp_count, mean, deviation));
      end
    end
  endfunction
endclass
