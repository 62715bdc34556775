// Stimulus synthesizer

localparam real INPUT_RATE = 38.4e6;
localparam real TWO_PI = 6.283185307179586;
localparam real TWO_POW_32 = 4294967296.0;
localparam real CARRIER_L1 = 1575.42e6;

// Front-end filter at the input rate, 4 MHz double-sided pass band
localparam int FILTER_HALF = 40;
localparam int FILTER_TAPS = 2 * FILTER_HALF + 1;
localparam real FILTER_BAND = 4.0e6;

// Noise after the filter, in level units
localparam real NOISE_SIGMA_OUT = 3.5;

// Deterministic random source
class acq_rng;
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

function automatic real frac_part(real x);
  return x - $floor(x);
endfunction

// One synthesized signal: a spread code, or a CW tone when cw is set
class acq_sig;
  bit          cw;
  int          code_len;
  bit          code[];
  int          boc_m;
  // Code chips per input sample, code Doppler included
  real         chips_per_input;
  // Input sample at which chip 0 of a code period starts
  real         epoch_at;
  real         doppler_hz;
  real         carrier_phase0;
  real         amplitude;
  real         cn0_dbhz;
  // Data sign changes every data_periods code periods, 0 for none
  int          data_periods;
  longint unsigned data_seed;
  bit          mp_on;
  real         mp_delay;
  real         mp_amp;
  real         mp_phase;

  function new(acq_rng rng, int code_len);
    this.code_len = code_len;
    code = new[code_len];
    foreach (code[k]) code[k] = rng.next64() >> 63;
    data_seed = rng.next64();
    carrier_phase0 = rng.uniform();
  endfunction

  function real code_phase(real n);
    return (n - epoch_at) * chips_per_input;
  endfunction

  function int data_sign(longint period);
    longint unsigned h;
    if (data_periods == 0) return 1;
    h = (longint'(period / data_periods) ^ data_seed) * 64'hD6E8_FEB8_6659_FD93;
    h ^= h >> 29;
    h = h * 64'hBF58_476D_1CE4_E5B9;
    return h[41] ? -1 : 1;
  endfunction

  function int symbol_at(real p);
    longint chip, period;
    int v, index;
    chip = longint'($floor(p));
    period = chip >= 0 ? chip / code_len : -((-chip + code_len - 1) / code_len);
    index = int'(chip - period * code_len);
    v = code[index] ? -1 : 1;
    if (boc_m != 0 && int'($floor(frac_part(p) * real'(boc_m))) % 2 == 1) v = -v;
    return v * data_sign(period);
  endfunction

  // Complex baseband value at input sample n
  function void value(real n, output real re, output real im);
    real ph, a;
    ph = TWO_PI * frac_part(carrier_phase0 + doppler_hz * n / INPUT_RATE);
    if (cw) a = amplitude;
    else a = amplitude * real'(symbol_at(code_phase(n)));
    re = a * $cos(ph);
    im = a * $sin(ph);
    if (mp_on && !cw) begin
      real a2;
      a2 = amplitude * mp_amp * real'(symbol_at(code_phase(n - mp_delay / chips_per_input)));
      re += a2 * $cos(ph + mp_phase);
      im += a2 * $sin(ph + mp_phase);
    end
  endfunction

  // Code window word j: bit b is chip 32 j + b, 1 for level -1
  function logic [31:0] code_word(int j);
    logic [31:0] w;
    w = '0;
    for (int b = 0; b < 32; b++)
      if (32 * j + b < code_len) w[b] = code[32 * j + b];
    return w;
  endfunction

  // First code epoch at or after input sample start, in input samples from it
  function real epoch_after(longint unsigned start);
    real periods, span;
    span = real'(code_len) / chips_per_input;
    periods = $ceil((real'(start) - epoch_at) / span);
    return epoch_at + periods * span - real'(start);
  endfunction

  function string describe();
    if (cw) return $sformatf("CW tone %0.1f Hz amplitude %0.2f", doppler_hz, amplitude);
    return $sformatf("%s code %0d chips, %0.4f Mcps, %0.1f dB-Hz, Doppler %0.1f Hz, data every %0d periods%s",
                     boc_m == 0 ? "BPSK-R" : $sformatf("sine-BOC M=%0d", boc_m), code_len, chips_per_input * INPUT_RATE / 1.0e6,
                     cn0_dbhz, doppler_hz, data_periods,
                     mp_on ? $sformatf(", multipath %0.2f chip at %0.2f", mp_delay, mp_amp) : "");
  endfunction
endclass

// Sum of signals and noise, front-end filter and 4-bit quantizer
class acq_synth;
  acq_rng rng;
  acq_sig sigs[$];
  real    taps[FILTER_TAPS];
  real    noise_sigma;
  bit     filter_on;
  real    ring_re[FILTER_TAPS];
  real    ring_im[FILTER_TAPS];
  longint raw_next;
  longint next_n;
  // Plain random codes instead of a synthesized signal
  bit     random_codes;
  int unsigned clips;

  function new(longint unsigned seed);
    rng = new(seed);
    set_filter(1'b1);
    restart(0);
  endfunction

  // Hamming-windowed sinc, unit gain at DC, or a single tap
  function void set_filter(bit on);
    real sum, sq, cutoff;
    filter_on = on;
    cutoff = FILTER_BAND / 2.0;
    sum = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) begin
      real x, h;
      x = real'(k - FILTER_HALF);
      if (!on) h = k == FILTER_HALF ? 1.0 : 0.0;
      else if (k == FILTER_HALF) h = 2.0 * cutoff / INPUT_RATE;
      else h = $sin(TWO_PI * cutoff / INPUT_RATE * x) / (3.141592653589793 * x);
      if (on) h = h * (0.54 + 0.46 * $cos(TWO_PI * x / real'(FILTER_TAPS - 1)));
      taps[k] = h;
      sum += h;
    end
    sq = 0.0;
    foreach (taps[k]) begin
      taps[k] = taps[k] / sum;
      sq += taps[k] * taps[k];
    end
    noise_sigma = NOISE_SIGMA_OUT / $sqrt(sq);
  endfunction

  // Amplitude of a signal at a C/N0, against the noise before the filter
  function real amplitude_for(real cn0_dbhz);
    return $sqrt($pow(10.0, cn0_dbhz / 10.0) * 2.0 * noise_sigma * noise_sigma / INPUT_RATE);
  endfunction

  // Restart the stream at input sample first
  function void restart(longint first);
    next_n = first;
    raw_next = first - FILTER_HALF;
  endfunction

  function acq_sig add_signal(int code_len, int boc_m, real chips_per_input, real epoch_at, real doppler_hz,
                              real cn0_dbhz, int data_periods);
    acq_sig s;
    s = new(rng, code_len);
    s.boc_m = boc_m;
    s.chips_per_input = chips_per_input;
    s.epoch_at = epoch_at;
    s.doppler_hz = doppler_hz;
    s.cn0_dbhz = cn0_dbhz;
    s.amplitude = amplitude_for(cn0_dbhz);
    s.data_periods = data_periods;
    sigs.push_back(s);
    return s;
  endfunction

  function acq_sig add_cw(real freq_hz, real amplitude);
    acq_sig s;
    s = new(rng, 1);
    s.cw = 1'b1;
    s.doppler_hz = freq_hz;
    s.amplitude = amplitude;
    sigs.push_back(s);
    return s;
  endfunction

  function void raw(longint n, output real re, output real im);
    re = noise_sigma * rng.gauss();
    im = noise_sigma * rng.gauss();
    foreach (sigs[s]) begin
      real a, b;
      sigs[s].value(real'(n), a, b);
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

  // Next input sample; the filter is centred, so the truth at n has no delay
  function void next(output logic [3:0] vi, output logic [3:0] vq);
    real acc_re, acc_im;
    int slot;
    if (random_codes) begin
      vi = 4'(rng.next64());
      vq = 4'(rng.next64() >> 8);
      next_n++;
      return;
    end
    if (!filter_on) begin
      raw(next_n, acc_re, acc_im);
      vi = quantize(acc_re);
      vq = quantize(acc_im);
      next_n++;
      return;
    end
    while (raw_next <= next_n + FILTER_HALF) begin
      slot = int'(raw_next % FILTER_TAPS);
      if (slot < 0) slot += FILTER_TAPS;
      raw(raw_next, ring_re[slot], ring_im[slot]);
      raw_next++;
    end
    slot = int'((next_n - FILTER_HALF) % FILTER_TAPS);
    if (slot < 0) slot += FILTER_TAPS;
    acc_re = 0.0;
    acc_im = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) begin
      acc_re += taps[k] * ring_re[slot];
      acc_im += taps[k] * ring_im[slot];
      slot = slot == FILTER_TAPS - 1 ? 0 : slot + 1;
    end
    vi = quantize(acc_re);
    vq = quantize(acc_im);
    next_n++;
  endfunction
endclass
