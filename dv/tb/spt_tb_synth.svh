// Signal synthesizer

localparam real SAMPLE_RATE = 38.4e6;
localparam real CHIP_RATE_1 = 1.023e6;
localparam real CHIP_RATE_10 = 10.23e6;
localparam real CARRIER_L1 = 1575.42e6;
localparam real TWO_PI = 6.283185307179586;
localparam real TWO_POW_32 = 4294967296.0;

// Front-end filter: 4 MHz double-sided pass band unless a test sets another,
// run at four times the sample rate so that the correlation peak of fast codes
// stays smooth
localparam int OVERSAMPLE = 4;
localparam real RAW_RATE = SAMPLE_RATE * OVERSAMPLE;
localparam int FIR_HALF = 128;
localparam int FIR_TAPS = 2 * FIR_HALF + 1;
localparam real FILTER_DEFAULT = 4.0e6;

// Noise after the filter, in level units
localparam real NOISE_SIGMA_OUT = 3.5;

// Noise-bandwidth factor: lags of the filtered noise in samples, and the
// Hermite terms of the quantizer's output correlation
localparam int NOISE_LAGS = 2 * FIR_HALF / OVERSAMPLE;
localparam int QUANT_TERMS = 4000;

// MBOC spreading of a synthesized signal
localparam int MBOC_NONE = 0;
localparam int MBOC_CBOC = 1;
localparam int MBOC_TMBOC = 2;

// Deterministic random source, the same in every simulator
class spt_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'd2685821657736338717;
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + int'(next64() % longint'(hi - lo + 1));
  endfunction

  function real gauss();
    real u1, u2;
    u1 = uniform();
    u2 = uniform();
    if (u1 < 1.0e-300) u1 = 1.0e-300;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction
endclass

function automatic real wrap_unit(real x);
  return x - $floor(x);
endfunction

function automatic longint floor_mod(longint a, longint m);
  longint r;
  r = a % m;
  if (r < 0) r += m;
  return r;
endfunction

// One synthesized satellite signal
class spt_sig;
  int          channel;
  int          code_len;
  bit          code[];
  int          sec_len;
  bit          sec[];
  real         chip_rate;
  real         carrier_freq;
  real         doppler;
  real         doppler_rate;
  // Step in the Doppler rate: doppler_rate_after from step_time (seconds) on
  bit          rate_step_on;
  real         rate_step_time;
  real         doppler_rate_after;
  real         code_phase0;
  real         carrier_phase0;
  real         amplitude;
  bit          data_on;
  int          bit_chips;
  longint unsigned data_seed;
  bit          mp_on;
  real         mp_delay;
  real         mp_amp;
  real         mp_phase;
  // Sub-chips of a sine-BOC chip (M = 2m/n), 0 for BPSK-R
  int          boc_m;
  // MBOC spreading in place of boc_m: MBOC_CBOC or MBOC_TMBOC
  int          mboc;
  // Carrier phase step of carrier_step cycles from sample carrier_step_at on
  real         carrier_step;
  real         carrier_step_at;

  // Code rate in chips per sample at sample n, code Doppler from the carrier
  // True code phase at sample n (fractional between samples), unwrapped chips
  function real code_phase(real n);
    real t;
    t = n / SAMPLE_RATE;
    return code_phase0 + chip_rate * (t + doppler_cycles(t) / carrier_freq);
  endfunction

  // True carrier phase at sample n, cycles
  function real carrier_phase(real n);
    if (carrier_step != 0.0 && n >= carrier_step_at)
      return carrier_phase0 + carrier_step + doppler_cycles(n / SAMPLE_RATE);
    return carrier_phase0 + doppler_cycles(n / SAMPLE_RATE);
  endfunction

  // Carrier cycles of the Doppler from time 0 to t
  function real doppler_cycles(real t);
    real after;
    if (!rate_step_on || t <= rate_step_time) return doppler * t + 0.5 * doppler_rate * t * t;
    after = t - rate_step_time;
    return doppler * rate_step_time + 0.5 * doppler_rate * rate_step_time * rate_step_time +
           (doppler + doppler_rate * rate_step_time) * after + 0.5 * doppler_rate_after * after * after;
  endfunction

  function real doppler_at(real n);
    real t;
    t = n / SAMPLE_RATE;
    if (!rate_step_on || t <= rate_step_time) return doppler + doppler_rate * t;
    return doppler + doppler_rate * rate_step_time + doppler_rate_after * (t - rate_step_time);
  endfunction

  // Data bit of bit index k
  function int data_sign(longint k);
    longint unsigned h;
    if (!data_on) return 1;
    h = (longint'(k) ^ data_seed) * 64'hD6E8_FEB8_6659_FD93;
    h ^= h >> 32;
    h = h * 64'hD6E8_FEB8_6659_FD93;
    return h[40] ? -1 : 1;
  endfunction

  // Chip level with secondary code and data at code phase p
  function int level_at(real p);
    longint k, chip;
    int v;
    k = longint'($floor(p));
    chip = floor_mod(k, code_len);
    v = code[chip] ? -1 : 1;
    if (sec_len > 0 && sec[floor_mod(k / code_len, sec_len)]) v = -v;
    return v * data_sign(longint'($floor(p / real'(bit_chips))));
  endfunction

  // Sine-phased subcarrier at code phase p: +1 on even sub-chips, -1 on odd
  function int subcarrier(real p);
    longint u;
    if (boc_m == 0) return 1;
    u = longint'($floor(wrap_unit(p) * real'(boc_m)));
    return u % 2 == 0 ? 1 : -1;
  endfunction

  // Sine-phased BOC(m,1) subcarrier of 2m sub-chips at code phase p
  function int boc_sub(real p, int sub);
    longint u;
    u = longint'($floor(wrap_unit(p) * real'(sub)));
    return u % 2 == 0 ? 1 : -1;
  endfunction

  // MBOC chip shape at code phase p. CBOC (Galileo E1) weights BOC(1,1) by
  // sqrt(10/11) and BOC(6,1) by sqrt(1/11), added on the data component and
  // subtracted on the pilot. TMBOC puts BOC(6,1) on chips 0, 4, 6 and 29 of
  // every 33 of the code (the GPS L1C pilot pattern) and BOC(1,1) elsewhere.
  function real mboc_shape(real p);
    longint chip;
    if (mboc == MBOC_CBOC)
      return $sqrt(10.0 / 11.0) * real'(boc_sub(p, 2)) + (data_on ? 1.0 : -1.0) * $sqrt(1.0 / 11.0) *
             real'(boc_sub(p, 12));
    chip = floor_mod(longint'($floor(p)), code_len) % 33;
    return real'(boc_sub(p, chip == 0 || chip == 4 || chip == 6 || chip == 29 ? 12 : 2));
  endfunction

  // Signal value of the spreading at code phase p, before the carrier
  function real shape_at(real p);
    if (mboc != MBOC_NONE) return real'(level_at(p)) * mboc_shape(p);
    return real'(symbol_at(p));
  endfunction

  // Chip level times subcarrier
  function int symbol_at(real p);
    return level_at(p) * subcarrier(p);
  endfunction

  // Complex baseband contribution at sample n
  function void value(real n, output real re, output real im);
    real p, ph, a;
    p = code_phase(n);
    ph = TWO_PI * wrap_unit(carrier_phase(n));
    a = amplitude * shape_at(p);
    re = a * $cos(ph);
    im = a * $sin(ph);
    if (mp_on) begin
      real a2, ph2;
      a2 = amplitude * mp_amp * shape_at(p - mp_delay);
      ph2 = ph + mp_phase;
      re += a2 * $cos(ph2);
      im += a2 * $sin(ph2);
    end
  endfunction

  // Code RAM word j (bit b is chip 32j+b), secondary words from 320
  function logic [31:0] code_word(int j);
    logic [31:0] w;
    w = '0;
    for (int b = 0; b < 32; b++) begin
      int k;
      k = 32 * j + b;
      if (k < code_len) w[b] = code[k];
    end
    return w;
  endfunction

  function logic [31:0] sec_word(int j);
    logic [31:0] w;
    w = '0;
    for (int b = 0; b < 32; b++) begin
      int k;
      k = 32 * j + b;
      if (k < sec_len) w[b] = sec[k];
    end
    return w;
  endfunction
endclass

// Sum of signals, noise, front-end filter and 4-bit quantizer
class spt_synth;
  spt_rng rng;
  spt_sig sigs[$];
  real    taps[FIR_TAPS];
  real    bandwidth;
  real    noise_sigma;
  real    noise_rate;
  real    ring_re[FIR_TAPS];
  real    ring_im[FIR_TAPS];
  longint raw_next;
  longint next_n;
  longint seed;
  int     clips;
  // Normalized autocorrelation of the quantized noise, lags 0 to NOISE_LAGS
  real    noise_rho[NOISE_LAGS + 1];
  real    quant_power;
  real    quant_terms[QUANT_TERMS];

  function new(longint seed);
    this.seed = seed;
    rng = new(seed);
    quantizer_terms();
    set_filter(FILTER_DEFAULT);
    restart();
  endfunction

  // Front-end filter of a double-sided pass band in Hz, or none for 0. Call it
  // before channels take their amplitudes and before the first sample.
  function void set_filter(real bandwidth_hz);
    real sum, sq, cutoff;
    bandwidth = bandwidth_hz;
    if (bandwidth_hz <= 0.0) begin
      foreach (taps[k]) taps[k] = k == FIR_HALF ? 1.0 : 0.0;
      noise_sigma = NOISE_SIGMA_OUT;
      noise_rate = SAMPLE_RATE;
      noise_correlation();
      return;
    end

    // Design the taps: Hamming-windowed sinc, unit gain at DC
    cutoff = bandwidth_hz / 2.0;
    sum = 0.0;
    for (int k = 0; k < FIR_TAPS; k++) begin
      real x, h;
      x = real'(k - FIR_HALF);
      if (k == FIR_HALF) h = 2.0 * cutoff / RAW_RATE;
      else h = $sin(TWO_PI * cutoff / RAW_RATE * x) / (3.141592653589793 * x);
      h = h * (0.54 + 0.46 * $cos(TWO_PI * x / real'(FIR_TAPS - 1)));
      taps[k] = h;
      sum += h;
    end
    sq = 0.0;
    for (int k = 0; k < FIR_TAPS; k++) begin
      taps[k] = taps[k] / sum;
      sq += taps[k] * taps[k];
    end
    noise_sigma = NOISE_SIGMA_OUT / $sqrt(sq);
    noise_rate = RAW_RATE;
    noise_correlation();
  endfunction

  // Output correlation of the quantizer for Gaussian inputs of correlation rho:
  // E[Q(x1) Q(x2)] = sum over n of b_n rho^n (Mehler's expansion). With
  // thresholds t_i (in sigma), each a step of 2 levels, Stein's lemma gives
  // b_n = (sum over i of 2 h_(n-1)(t_i) phi(t_i))^2 / n, where h_m is the
  // Hermite polynomial He_m scaled by 1 / sqrt(m!).
  function void quantizer_terms();
    real t[15], h_prev[15], h[15], phi[15];
    real sum;
    foreach (t[i]) begin
      t[i] = 2.0 * real'(i - 7) / NOISE_SIGMA_OUT;
      phi[i] = $exp(-0.5 * t[i] * t[i]) / $sqrt(TWO_PI);
      h_prev[i] = 0.0;
      h[i] = 1.0;
    end
    for (int n = 1; n <= QUANT_TERMS; n++) begin
      sum = 0.0;
      foreach (t[i]) sum += 2.0 * h[i] * phi[i];
      quant_terms[n - 1] = sum * sum / real'(n);
      foreach (t[i]) begin
        real h_next;
        h_next = (t[i] * h[i] - $sqrt(real'(n - 1)) * h_prev[i]) / $sqrt(real'(n));
        h_prev[i] = h[i];
        h[i] = h_next;
      end
    end

    // Output power from the cell probabilities, by Simpson's rule on each cell
    quant_power = 0.0;
    for (int v = 0; v < 8; v++) begin
      real lo, hi, step, p;
      int level;
      level = 2 * v + 1;
      lo = 2.0 * real'(v) / NOISE_SIGMA_OUT;
      hi = v == 7 ? 12.0 : 2.0 * real'(v + 1) / NOISE_SIGMA_OUT;
      step = (hi - lo) / 256.0;
      p = 0.0;
      for (int j = 0; j <= 256; j++) begin
        real z, w;
        z = lo + step * real'(j);
        w = (j == 0 || j == 256) ? 1.0 : (j % 2 == 1 ? 4.0 : 2.0);
        p += w * $exp(-0.5 * z * z);
      end
      p = p * step / 3.0 / $sqrt(TWO_PI);
      quant_power += 2.0 * real'(level * level) * p;
    end
  endfunction

  // Correlation of the quantizer's output at input correlation rho, normalized
  function real quantized_corr(real rho);
    real sum, power;
    sum = 0.0;
    power = rho;
    for (int n = 0; n < QUANT_TERMS; n++) begin
      sum += quant_terms[n] * power;
      power *= rho;
      if (power < 1.0e-30 && power > -1.0e-30) break;
    end
    return sum / quant_power;
  endfunction

  // Noise correlation at the block: the taps at the raw rate, taken every
  // OVERSAMPLE raw samples, then through the quantizer
  function void noise_correlation();
    real zero;
    zero = 0.0;
    foreach (taps[k]) zero += taps[k] * taps[k];
    noise_rho[0] = 1.0;
    for (int lag = 1; lag <= NOISE_LAGS; lag++) begin
      real r;
      r = 0.0;
      for (int k = 0; k + OVERSAMPLE * lag < FIR_TAPS; k++) r += taps[k] * taps[k + OVERSAMPLE * lag];
      noise_rho[lag] = quantized_corr(r / zero);
    end
  endfunction

  function string filter_str();
    if (bandwidth <= 0.0) return "no front-end filter";
    return $sformatf("front-end filter %0d MHz double-sided", int'(bandwidth / 1.0e6));
  endfunction

  // Signal amplitude for a C/N0 in dB-Hz, referred to the noise before the filter
  function real amplitude_for(real cn0_dbhz);
    return $sqrt($pow(10.0, cn0_dbhz / 10.0) * 2.0 * noise_sigma * noise_sigma / noise_rate);
  endfunction

  // Correlation of the filtered code with an ideal replica at offset tau chips
  function real filtered_corr(real tau, real chips_per_sample);
    real r;
    r = 0.0;
    for (int k = 0; k < FIR_TAPS; k++) begin
      real x;
      x = tau + real'(k - FIR_HALF) * chips_per_sample / OVERSAMPLE;
      if (x < 0) x = -x;
      if (x < 1.0) r += taps[k] * (1.0 - x);
    end
    return r;
  endfunction

  // Slope of the normalized early-minus-late discriminator, per chip
  function real disc_slope(real chips_per_sample, real half_spacing);
    real d[2];
    for (int s = 0; s < 2; s++) begin
      real eps, e, l;
      eps = s == 0 ? -0.05 : 0.05;
      e = filtered_corr(eps + half_spacing, chips_per_sample);
      l = filtered_corr(eps - half_spacing, chips_per_sample);
      d[s] = (e - l) / (e + l);
    end
    return (d[0] - d[1]) / 0.1;
  endfunction

  // Start the sample stream at sample first
  function void restart(longint first = 0);
    next_n = first;
    raw_next = OVERSAMPLE * first - FIR_HALF;
    clips = 0;
    rng = new(seed);
  endfunction

  function void add(spt_sig s);
    sigs.push_back(s);
  endfunction

  function void remove(spt_sig s);
    foreach (sigs[k]) begin
      if (sigs[k] == s) begin
        sigs.delete(k);
        return;
      end
    end
  endfunction

  function void remove_all();
    sigs.delete();
  endfunction

  // Unfiltered value at raw index m: signals and thermal noise
  function void raw(longint m, output real re, output real im);
    real n;
    n = real'(m) / OVERSAMPLE;
    re = noise_sigma * rng.gauss();
    im = noise_sigma * rng.gauss();
    foreach (sigs[s]) begin
      real a, b;
      sigs[s].value(n, a, b);
      re += a;
      im += b;
    end
  endfunction

  function logic [3:0] quantize(real x);
    int v;
    v = int'($floor(x / 2.0));
    if (v > 7 || v < -8) clips++;
    if (v > 7) v = 7;
    if (v < -8) v = -8;
    return 4'(v);
  endfunction

  // Next output sample; the filter is centred, so truth at n needs no delay
  function void next(output logic [3:0] i, output logic [3:0] q);
    real acc_re, acc_im;
    longint first;
    int slot;

    // Without a filter the sample is the signal at its own instant
    if (bandwidth <= 0.0) begin
      raw(OVERSAMPLE * next_n, acc_re, acc_im);
      i = quantize(acc_re);
      q = quantize(acc_im);
      next_n++;
      return;
    end
    while (raw_next <= OVERSAMPLE * next_n + FIR_HALF) begin
      slot = int'(floor_mod(raw_next, FIR_TAPS));
      raw(raw_next, ring_re[slot], ring_im[slot]);
      raw_next++;
    end
    first = OVERSAMPLE * next_n - FIR_HALF;
    slot = int'(floor_mod(first, FIR_TAPS));
    acc_re = 0.0;
    acc_im = 0.0;
    for (int k = 0; k < FIR_TAPS; k++) begin
      acc_re += taps[k] * ring_re[slot];
      acc_im += taps[k] * ring_im[slot];
      slot = slot == FIR_TAPS - 1 ? 0 : slot + 1;
    end
    i = quantize(acc_re);
    q = quantize(acc_im);
    next_n++;
  endfunction
endclass
