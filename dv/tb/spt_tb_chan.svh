// Channel scenarios: signal, configuration words and handover

// Loop gains, per integration (see the coefficient formulas below)
typedef struct {
  real pll_prop;
  real pll_int;
  real fll;
  real dll_prop;
  real dll_int;
} loop_gains_t;

function automatic loop_gains_t gains(real pll_prop, real pll_int, real fll, real dll_prop,
                                      real dll_int);
  loop_gains_t g;
  g.pll_prop = pll_prop;
  g.pll_int = pll_int;
  g.fll = fll;
  g.dll_prop = dll_prop;
  g.dll_int = dll_int;
  return g;
endfunction

// Wide set: FLL-assisted PLL; tracking set: PLL alone
function automatic loop_gains_t gains_wide();
  return gains(0.25, 0.025, 0.10, 0.25, 0.0);
endfunction

function automatic loop_gains_t gains_track();
  return gains(0.12, 0.008, 0.0, 0.15, 0.0);
endfunction

// Tracking set for BPSK-R(10), whose filtered peak gives a flat discriminator
function automatic loop_gains_t gains_track_fast();
  return gains(0.12, 0.008, 0.0, 0.06, 0.0);
endfunction

function automatic loop_gains_t gains_open();
  return gains(0.0, 0.0, 0.0, 0.0, 0.0);
endfunction

// Coefficient word m * 2^s nearest a gain, mantissa below 2^15
function automatic logic [31:0] coef_word(real gain);
  int shift;
  real m;
  if (gain <= 0.0) return '0;
  shift = 0;
  m = gain;
  while (m >= 32767.5 && shift < 31) begin
    m = m / 2.0;
    shift++;
  end
  return {11'd0, 5'(shift), 16'(longint'(m + 0.5))};
endfunction

// Randomized channel parameters; integers keep the solver simple
class spt_chan_scn;
  rand bit          fast_code;
  rand bit          pilot;
  rand bit          two_epochs;
  rand int unsigned sec_len;
  rand int          doppler_hz;
  rand int          doppler_err_hz;
  rand int          code_err_mchip;
  rand int unsigned phase_err_mcyc;
  rand int unsigned code_phase_mchip;
  rand int unsigned carrier_phase_mcyc;
  rand bit          mp_on;
  rand int unsigned mp_delay_mchip;
  rand int unsigned mp_amp_pct;
  rand int unsigned mp_phase_mdeg;
  rand int unsigned cn0_cdb;

  constraint c_sec {
    sec_len inside {0, [3:12]};
  }
  constraint c_doppler {
    doppler_hz inside {[-4000:4000]};
    doppler_err_hz inside {[-60:60]};
  }
  constraint c_code_err {
    code_err_mchip inside {[-280:280]};
  }
  constraint c_phases {
    phase_err_mcyc < 1000;
    code_phase_mchip < 1000000;
    carrier_phase_mcyc < 1000;
  }
  constraint c_mp {
    soft mp_on == 0;
    mp_delay_mchip inside {[100:500]};
    mp_amp_pct inside {[30:50]};
    mp_phase_mdeg < 360000;
  }
  constraint c_cn0 {
    if (fast_code) soft cn0_cdb inside {[7300:7500]};
    else soft cn0_cdb inside {[6400:6600]};
  }
endclass

// One configured channel
class spt_chan extends spt_truth;
  int unsigned channel;
  spt_chan_scn scn;
  spt_sig      sig;
  logic [31:0] cfg[CFG_WORDS_ALL];
  logic [31:0] ho[7];
  int unsigned epoch_len;
  int unsigned code_len;
  int unsigned integ_epochs;
  real         chips_per_sample;
  real         integ_samples;
  real         half_spacing;
  real         slope;
  real         slope_wide;
  real         slope_track;
  int unsigned boc_m;
  string       signal_name;
  int unsigned start_block;
  bit          open_loop;
  // Handover code error added to the scenario's, chips
  real         code_offset;
  // Front end the channel was built for, its noise-bandwidth factor (Q4.12) and its
  // C/N0 offset (dB-Hz times 256), both rounded to nearest by the cast
  spt_synth    front_end;
  int unsigned nbw;
  int          cn0_offset;

  function new(int unsigned channel);
    super.new();
    this.channel = channel;
    integ_epochs = 1;
    code_offset = 0.0;
  endfunction

  // Signal and words from the scenario: short test codes of 63 or 511 chips an epoch
  function void build(spt_chan_scn scn, spt_synth synth, bit secondary_enable, loop_gains_t wide,
                      loop_gains_t track);
    int unsigned epoch;
    epoch = scn.fast_code ? 511 : 63;
    build_code(scn, synth, secondary_enable, wide, track, epoch, scn.two_epochs ? 2 * epoch : epoch,
               scn.fast_code ? CHIP_RATE_10 : CHIP_RATE_1, scn.sec_len);
  endfunction

  // Signal and words for a code of any length and chip rate
  function void build_code(spt_chan_scn scn, spt_synth synth, bit secondary_enable, loop_gains_t wide,
                           loop_gains_t track, int unsigned epoch, int unsigned length, real chip_rate,
                           int unsigned sec_len);
    bit fast;
    this.scn = scn;
    fast = chip_rate > 5.0e6;
    sig = new();
    sig.channel = channel;
    epoch_len = epoch;
    code_len = length;
    sig.code_len = code_len;
    sig.code = new[code_len];
    foreach (sig.code[k]) sig.code[k] = 1'($urandom);
    sig.sec_len = secondary_enable ? int'(sec_len) : 0;
    sig.sec = new[sig.sec_len > 0 ? sig.sec_len : 1];
    foreach (sig.sec[k]) sig.sec[k] = 1'($urandom);
    sig.chip_rate = chip_rate;
    sig.carrier_freq = CARRIER_L1;
    sig.doppler = real'(scn.doppler_hz);
    sig.doppler_rate = 0.0;
    sig.code_phase0 = real'(scn.code_phase_mchip) / 1000.0;
    sig.carrier_phase0 = real'(scn.carrier_phase_mcyc) / 1000.0;
    sig.amplitude = synth.amplitude_for(real'(scn.cn0_cdb) / 100.0);
    sig.data_on = !scn.pilot;
    sig.bit_chips = epoch_len * integ_epochs;
    sig.data_seed = {$urandom, $urandom};
    sig.mp_on = scn.mp_on;
    sig.mp_delay = real'(scn.mp_delay_mchip) / 1000.0;
    sig.mp_amp = real'(scn.mp_amp_pct) / 100.0;
    sig.mp_phase = TWO_PI * real'(scn.mp_phase_mdeg) / 360000.0;

    chips_per_sample = sig.chip_rate / SAMPLE_RATE;
    integ_samples = real'(epoch_len * integ_epochs) / chips_per_sample;
    half_spacing = fast ? 0.45 : 0.25;
    slope = synth.disc_slope(chips_per_sample, half_spacing);
    slope_wide = slope;
    slope_track = slope;
    boc_m = 0;
    signal_name = $sformatf("BPSK-R(%0d)", fast ? 10 : 1);

    foreach (cfg[w]) cfg[w] = '0;
    cfg[CH_MODE / 4] = {30'd0, scn.pilot, 1'b0};
    cfg[CH_CODE / 4] = {2'd0, 14'(epoch_len), 2'd0, 14'(code_len)};
    cfg[CH_INTEG / 4] = {4'd0, 12'(sig.sec_len), 8'(code_len / epoch_len), 8'(integ_epochs)};
    cfg[CH_SPACING / 4] = 32'(longint'(half_spacing * TWO_POW_32));
    cfg[CH_CODE_NOMINAL / 4] = 32'(longint'(chips_per_sample * TWO_POW_32 + 0.5));
    cfg[CH_AID / 4] = 32'(aid_scale(sig.chip_rate / sig.carrier_freq));
    cfg[CH_KAPPA / 4] = '0;
    // SIG_THR 3.0, AVG_SHIFT 2, LOCK_ON 3, LOCK_OFF 4
    cfg[CH_MON0 / 4] = {8'd4, 8'd3, 4'd0, 4'd2, 8'd48};
    // PLI_THR 0.08 cycle; SETTLE 8, at least 2^AVG_SHIFT, which COMMIT needs for sine-BOC
    cfg[CH_MON1 / 4] = {8'd8, 8'd0, 16'd5243};
    set_monitor_defaults();
    set_gains(CH_COEF_TRACK / 4, fast && track.dll_prop > 0.0 ? gains_track_fast() : track, slope);
    set_gains(CH_COEF_WIDE / 4, wide, slope);
    front_end = synth;
    set_nbw();
  endfunction

  // Normalized autocorrelation of the prompt replica at a lag in chips, for a
  // random code: the aperiodic autocorrelation of the chip's M sub-chips of
  // alternating sign (one for BPSK-R), linear between whole sub-chip lags
  function real replica_corr(real lag_chips);
    int sub, whole;
    real x, frac, at_whole, at_next;
    sub = boc_m == 0 ? 1 : int'(boc_m);
    x = (lag_chips < 0.0 ? -lag_chips : lag_chips) * real'(sub);
    whole = int'($floor(x));
    frac = x - real'(whole);
    at_whole = whole < sub ? real'(sub - whole) * (whole % 2 == 0 ? 1.0 : -1.0) : 0.0;
    at_next = whole + 1 < sub ? real'(sub - whole - 1) * (whole % 2 == 0 ? -1.0 : 1.0) : 0.0;
    return ((1.0 - frac) * at_whole + frac * at_next) / real'(sub);
  endfunction

  // Noise-bandwidth factor g: the quantized noise correlation of the front end
  // against the replica correlation, over every lag in samples
  function real noise_bandwidth();
    real g;
    g = 1.0;
    for (int lag = 1; lag <= NOISE_LAGS; lag++)
      g += 2.0 * front_end.noise_rho[lag] * replica_corr(real'(lag) * chips_per_sample);
    return g;
  endfunction

  // Noise-bandwidth factor of the front end alone, g_w: the g of a replica much
  // narrower than the filter, the sum of the noise correlation over every lag
  function real front_end_bandwidth();
    real g;
    g = 1.0;
    for (int lag = 1; lag <= NOISE_LAGS; lag++) g += 2.0 * front_end.noise_rho[lag];
    return g;
  endfunction

  // Prompt power lost in the front-end filter against an unfiltered replica, dB
  function real filter_loss_db();
    real peak;
    peak = 0.0;
    foreach (front_end.taps[k])
      peak += front_end.taps[k] * replica_corr(real'(k - FIR_HALF) * chips_per_sample / real'(OVERSAMPLE));
    return -20.0 * $log10(peak);
  endfunction

  // C/N0 the monitor should read for this signal, from the synthesized amplitude, the
  // taps and the quantizer: the filter's loss of prompt power and of the noise outside
  // its pass band (g_w / g), which CN0_OFFSET gives back, the signal's share of the
  // input power behind the noise floor, and the carrier table, whose fundamental holds
  // 41.5 of its mean power of 42
  function real expected_cn0_db();
    real in_band, noise;
    in_band = 0.0;
    foreach (front_end.taps[j])
      foreach (front_end.taps[k])
        in_band += front_end.taps[j] * front_end.taps[k] *
                   replica_corr(real'(j - k) * chips_per_sample / real'(OVERSAMPLE));
    noise = 2.0 * front_end.quant_power;
    return real'(scn.cn0_cdb) / 100.0 - filter_loss_db() + 10.0 * $log10(front_end_bandwidth() / noise_bandwidth()) +
           real'(cn0_offset) / 256.0 -
           10.0 * $log10(1.0 + sig.amplitude * sig.amplitude * in_band / noise) - 10.0 * $log10(42.0 / 41.5);
  endfunction

  // MON3 from the front end, the modulation and the code rate: NBW, and the C/N0
  // offset 10 log10(g / (g_w h)), so that C/N0 reads before the filter
  function void set_nbw();
    int unsigned w;
    real g, loss;
    g = noise_bandwidth();
    nbw = g * 4096.0 >= 65535.0 ? 65535 : int'(g * 4096.0);
    loss = filter_loss_db() + 10.0 * $log10(g / front_end_bandwidth());
    cn0_offset = int'(256.0 * loss);
    // Write the word only where the package's word count has it
    w = W_MON3;
    if (w < CFG_WORDS_ALL) cfg[w] = {16'(cn0_offset), 16'(nbw)};
    $display("channel %0d: NBW %0d (g %0.4f), CN0_OFFSET %0d (%0.3f dB) for %s at %0.3f Mcps, %s", channel, nbw, g,
             cn0_offset, loss, signal_name, chips_per_sample * SAMPLE_RATE / 1.0e6, front_end.filter_str());
  endfunction

  // Monitor window: ENERGY_THR 0.5, WD_THR 0.75, WD_LIMIT 3, SLIP_THR 0.2 cycle;
  // STEP 0.1875 chip over 17 offsets, DWELL 2, MAX_FAIL 3; WAIT 40, LOCK_HOLD 10, RAMP_HOLD 4
  function void set_monitor_defaults();
    cfg[W_MON2] = {8'd51, 8'd3, 8'd12, 8'd8};
    cfg[W_REC0] = {4'd3, 4'd2, 8'd17, 16'd12288};
    cfg[W_REC1] = {8'd0, 8'd4, 8'd10, 8'd40};
  endfunction

  // Scale of AID, 24 bits
  function int unsigned aid_scale(real ratio);
    longint s, limit;
    limit = (longint'(1) << 24) - 1;
    s = longint'(ratio * 16777216.0 + 0.5);
    return s > limit ? int'(limit) : int'(s);
  endfunction

  // Coefficients for this integration time and discriminator slope:
  // a carrier term moves the phase by gain times the error in one integration,
  // and a code term moves the code phase by gain times the code error.
  function void set_gains(int unsigned base, loop_gains_t g, real slope);
    real two40;
    two40 = 1099511627776.0;
    cfg[base + COEF_DLL_K1] = coef_word(g.dll_prop * 2.0 * two40 / (integ_samples * slope));
    cfg[base + COEF_DLL_K2] = coef_word(g.dll_int * 2.0 * two40 / (integ_samples * slope));
    cfg[base + COEF_PLL_K1] = coef_word(g.pll_prop * two40 / integ_samples);
    cfg[base + COEF_PLL_K2] = coef_word(g.pll_int * two40 / integ_samples);
    cfg[base + COEF_PLL_K3] = '0;
    cfg[base + COEF_FLL_K1] = coef_word(g.fll * two40 / integ_samples);
    cfg[base + COEF_FLL_K2] = '0;
  endfunction

  // Handover words for a start block, from the truth plus the scenario's errors
  function void handover(int unsigned block);
    longint n0, k;
    real p, frac, ph, dopp, rate;
    start_block = block;
    n0 = longint'(block) * BLOCK_SAMPLES;
    p = sig.code_phase(real'(n0)) + real'(scn.code_err_mchip) / 1000.0 + code_offset;
    k = longint'($floor(p));
    frac = p - real'(k);
    dopp = sig.doppler_at(real'(n0)) + real'(scn.doppler_err_hz);
    rate = sig.chip_rate * (1.0 + dopp / sig.carrier_freq) / SAMPLE_RATE;
    ph = wrap_unit(sig.carrier_phase(real'(n0)) + real'(scn.phase_err_mcyc) / 1000.0);
    set_handover(block, floor_mod(k, code_len), longint'(frac * TWO_POW_32),
                 longint'(rate * TWO_POW_32 + 0.5), longint'(ph * TWO_POW_32), dopp / SAMPLE_RATE,
                 floor_mod(k / code_len, sig.sec_len > 0 ? sig.sec_len : 1),
                 floor_mod(k / epoch_len, integ_epochs));
  endfunction

  function void set_handover(int unsigned block, longint chip, longint frac, longint code_rate,
                             longint phase, real carrier_cycles_per_sample, longint sec, longint ecount = 0);
    longint crate;
    crate = longint'($floor(carrier_cycles_per_sample * TWO_POW_32 + 0.5));
    ho[0] = block;
    ho[1] = {2'd0, 14'(chip % epoch_len), 2'd0, 14'(chip)};
    ho[2] = 32'(frac);
    ho[3] = 32'(code_rate);
    ho[4] = 32'(phase);
    ho[5] = 32'(crate);
    ho[6] = {5'd0, 11'(sig.sec_len > 0 ? sec : 0), 8'd0, 8'(ecount)};
  endfunction

  // Code rate of exactly r (chips a sample times 2^32), no code Doppler and no aiding
  function void set_exact_rate(longint r, spt_synth synth, loop_gains_t wide, loop_gains_t track);
    sig.chip_rate = real'(r) / TWO_POW_32 * SAMPLE_RATE;
    sig.carrier_freq = 1.0e30;
    chips_per_sample = real'(r) / TWO_POW_32;
    cfg[CH_CODE_NOMINAL / 4] = 32'(r);
    cfg[CH_AID / 4] = '0;
    slope = synth.disc_slope(chips_per_sample, half_spacing);
    if (boc_m == 0) begin
      slope_wide = slope;
      slope_track = slope;
    end
    set_integ(integ_epochs, wide, track);
    set_nbw();
  endfunction

  // Integration length in epochs, with coefficients scaled to it
  function void set_integ(int unsigned epochs, loop_gains_t wide, loop_gains_t track);
    integ_epochs = epochs;
    integ_samples = real'(epoch_len * integ_epochs) / chips_per_sample;
    cfg[CH_INTEG / 4][7:0] = 8'(epochs);
    set_gains(CH_COEF_TRACK / 4, track, slope_track);
    set_gains(CH_COEF_WIDE / 4, wide, slope_wide);
  endfunction

  // Sine-BOC(m, n) with M = 2m/n on a signal built by build_code. Kappa ramps from
  // 0 to 0.3 in steps of 1/32; each coefficient set is scaled to the PCF slope at its
  // kappa, 2 / (2w - 2hs) with the half-width w = (1 - k) / (M (2 - k)).
  function void set_boc(int unsigned m, int unsigned n, real half_spacing_chips, loop_gains_t wide,
                        loop_gains_t track);
    int unsigned pull, rise, step;
    boc_m = 2 * m / n;
    sig.boc_m = int'(boc_m);
    signal_name = $sformatf("BOC(%0d,%0d)", m, n);
    half_spacing = half_spacing_chips;
    pull = 0;
    rise = 77;
    step = 8;
    cfg[CH_MODE / 4] = {24'd0, 4'(boc_m), 2'd0, scn.pilot, 1'b1};
    cfg[CH_SPACING / 4] = 32'(longint'(half_spacing * TWO_POW_32 + 0.5));
    cfg[CH_KAPPA / 4] = {8'd0, 8'(step), 8'(rise), 8'(pull)};
    slope_wide = pcf_slope(pull);
    slope_track = pcf_slope(rise);
    set_boc_monitor();
    set_gains(CH_COEF_TRACK / 4, track, slope_track);
    set_gains(CH_COEF_WIDE / 4, wide, slope_wide);
    set_nbw();
  endfunction

  virtual function bit boc();
    return boc_m != 0;
  endfunction

  // Half-width of the PCF main peak at kappa k (Q0.8), chips
  virtual function real pcf_half_width(int unsigned k);
    real kappa;
    kappa = real'(k) / 256.0;
    return (1.0 - kappa) / (real'(boc_m) * (2.0 - kappa));
  endfunction

  function real pcf_slope(int unsigned k);
    return 2.0 / (2.0 * pcf_half_width(k) - 2.0 * half_spacing);
  endfunction

  // Monitor of a sine-BOC channel. The energy test passes at the main peak with
  // E/P^2 of 0.72 (M 2) and 0.18 (M 4) against 0 on a side peak, so its threshold
  // is 0.375 and 0.0625. For M 6 and above the main peak gives under 1/16 and the
  // test is left open (0). The watchdog compares average powers: VE and VL carry
  // ((M - 1) / M)^2 of the prompt power on the main peak and more than it on a
  // side peak, so the threshold is 1.0 up to M 4 and higher above, where the
  // main-peak ratio nears the good edge of 0.75. Settling covers eight dumps,
  // twice 2^AVG_SHIFT. WAIT grows with the sweep.
  function void set_boc_monitor();
    int unsigned energy_thr, wd_thr, rec_step, count, pull, wait_dumps;
    energy_thr = boc_m == 2 ? 6 : (boc_m == 4 ? 1 : 0);
    wd_thr = boc_m <= 4 ? 16 : (boc_m == 6 ? 20 : 24);
    cfg[W_MON2] = {8'd51, 8'd3, 8'(wd_thr), 8'(energy_thr)};
    cfg[CH_MON1 / 4] = {8'd8, 8'd1, 16'd5243};

    // Widest sweep step under the half-width at the pull-in kappa, covering 3 chips
    pull = cfg[CH_KAPPA / 4][7:0];
    rec_step = (65536 * (256 - pull) - 1) / (boc_m * (512 - pull));
    if (rec_step > 12288) rec_step = 12288;
    count = (3 * 65536 + rec_step - 1) / rec_step + 1;
    cfg[W_REC0] = {4'd3, 4'd2, 8'(count), 16'(rec_step)};
    wait_dumps = 40 + 3 * (count - 17);
    if (wait_dumps > 255) wait_dumps = 255;
    cfg[W_REC1] = {8'd0, 8'd4, 8'd10, 8'(wait_dumps)};
  endfunction

  // Monitor settings the specification recommends for 1 ms integrations in the
  // build with VE and VL; the sine-BOC fields are ignored for BPSK-R. The
  // recommendations stop at M 4, so M 6 and above keep the watchdog threshold of
  // set_boc_monitor, above their main-peak power ratio. The tests take a record
  // about every integration, far more often than the 24 integrations that the
  // recommended WINDOW needs, so WINDOW stays at one dump.
  function void set_recommended_monitor();
    int unsigned rec_step, count, wd_thr;
    wd_thr = boc_m <= 4 ? 16 : (boc_m == 6 ? 20 : 24);
    cfg[CH_MON0 / 4] = {8'd8, 8'd4, 4'd2, 4'd3, 8'd40};
    cfg[CH_MON1 / 4] = {8'd32, 8'd1, 16'd5243};
    cfg[W_MON2] = {8'(scn.pilot ? 41 : 30), 8'd8, 8'(wd_thr), 8'(boc_m == 2 ? 3 : (boc_m == 4 ? 1 : 0))};

    // 0.75 of the half-width at kappa 0 for M 2 and half of it above, fewest offsets over 3 chips
    rec_step = boc_m <= 2 ? 12288 : 16384 / boc_m;
    count = (3 * 65536 + rec_step - 1) / rec_step + 1;
    cfg[W_REC0] = {4'd3, 4'd4, 8'(count), 16'(rec_step)};
    cfg[W_REC1] = {8'd0, 8'd10, 8'd20, 8'd80};
  endfunction

  // Code phase of the truth that puts an integration boundary half a sample
  // before sample e, so that a handover from the truth dumps first at e
  function void place_boundary(longint e);
    real integ_chips, rel, step;
    longint k;
    integ_chips = real'(epoch_len * integ_epochs);
    sig.code_phase0 = 0.0;
    rel = sig.code_phase(real'(e));
    step = rel - sig.code_phase(real'(e - 1));
    k = longint'($floor(rel / integ_chips)) + 2;
    sig.code_phase0 = real'(k) * integ_chips - rel + 0.5 * step;
  endfunction

  // Samples of the next integration boundaries of the truth after sample n
  function longint next_boundary(longint n);
    real p, integ_chips;
    longint target, lo, hi;
    integ_chips = real'(epoch_len * integ_epochs);
    p = sig.code_phase(real'(n));
    target = longint'($floor(p / integ_chips)) + 1;
    lo = n;
    hi = n + longint'(integ_samples * 2.0) + 2;
    while (hi - lo > 1) begin
      longint mid;
      mid = (lo + hi) / 2;
      if (sig.code_phase(real'(mid)) >= real'(target) * integ_chips) hi = mid;
      else lo = mid;
    end
    return hi;
  endfunction

  // Code error of a record against the truth at its sample, chips
  virtual function real code_error(meas_rec_t r);
    longint s;
    real truth, seen, e;
    s = longint'(r.sample[SAMPLE_TAG_W-1:OFFSET_W]) * BLOCK_SAMPLES + longint'(r.sample[OFFSET_W-1:0]);
    truth = sig.code_phase(real'(s));
    truth = truth - real'(code_len) * $floor(truth / real'(code_len));
    seen = real'(r.code_chip) + real'(r.code_frac) / TWO_POW_32;
    e = seen - truth;
    if (e >= real'(code_len) / 2.0) e -= real'(code_len);
    if (e < -real'(code_len) / 2.0) e += real'(code_len);
    return e;
  endfunction
endclass
