// Sine-BOC dump stimulus and reference loops

package spt_lp_boc_pkg;
  import spt_pkg::*;
  import spt_lp_model_pkg::*;
  import spt_lp_tb_pkg::*;

  localparam int NOISE_PARTS = 2 * NUM_CORR;
  localparam real CODE_PER_CARRIER = 1.0 / 1540.0;
  localparam real TWO_24 = 16777216.0;
  localparam real TWO_15 = 32768.0;
  localparam real TWO_16 = 65536.0;

  function automatic real sinc(real x);
    if (x < 1.0e-9 && x > -1.0e-9) return 1.0;
    return $sin(PI * x) / (PI * x);
  endfunction

  function automatic real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Value of a coefficient word, m 2^s
  function automatic real coef_value(logic [31:0] word);
    return real'(word[15:0]) * (2.0 ** real'(word[20:16]));
  endfunction

  // Nearest coefficient word: the smallest shift that fits the mantissa
  function automatic logic [31:0] coef_word(real value);
    int shift;
    longint mant;
    if (value <= 0.0) return 32'h0;
    shift = 0;
    while (value / (2.0 ** shift) > 65535.0 && shift < 31) shift++;
    mant = longint'($rtoi(value / (2.0 ** shift) + 0.5));
    if (mant > 65535) mant = 65535;
    return {11'h0, 5'(shift), 16'(mant)};
  endfunction

  // Half-width of the PCF main peak and the slope of the normalized discriminator inside it
  function automatic real pcf_half_width(int m, real kappa);
    return (1.0 - kappa) / (real'(m) * (2.0 - kappa));
  endfunction

  function automatic real pcf_gain(int m, real kappa, real delta);
    return 2.0 / (2.0 * pcf_half_width(m, kappa) - delta);
  endfunction

  // Correlation of the received signal with the three local symbols, and the noise root
  class boc_shape;
    int  m;
    int  grid;
    int  low;
    real values[3][$];
    real root[NUM_CORR][NUM_CORR];
    real delta;
    bit  bpsk;

    // Read a table written by the stimulus script
    function bit load(string path);
      int fd;
      int count;
      int n;
      real v[3];
      string word;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("boc_shape: Error: cannot open %s", path);
        return 1'b0;
      end
      n = $fscanf(fd, "%s %d %d %d %d", word, m, grid, low, count);
      if (n != 5 || word != "shape") begin
        $display("boc_shape: Error: bad header in %s", path);
        $fclose(fd);
        return 1'b0;
      end
      for (int i = 0; i < count; i++) begin
        n = $fscanf(fd, "%f %f %f", v[0], v[1], v[2]);
        if (n != 3) begin
          $display("boc_shape: Error: %s ends at row %0d of %0d", path, i, count);
          $fclose(fd);
          return 1'b0;
        end
        for (int k = 0; k < 3; k++) values[k].push_back(v[k]);
      end
      n = $fscanf(fd, "%s %f", word, delta);
      if (n != 2 || word != "root") begin
        $display("boc_shape: Error: no noise root in %s", path);
        $fclose(fd);
        return 1'b0;
      end
      for (int i = 0; i < NUM_CORR; i++)
        for (int k = 0; k < NUM_CORR; k++) n += $fscanf(fd, "%f", root[i][k]);
      $fclose(fd);
      if (n != 2 + NUM_CORR * NUM_CORR) begin
        $display("boc_shape: Error: short noise root in %s", path);
        return 1'b0;
      end
      bpsk = 1'b0;
      return 1'b1;
    endfunction

    // BPSK-R: triangle for E1, L1, P, VE and VL, nothing on E2 and L2, independent noise
    function void make_bpsk(real half_spacing);
      m = 1;
      grid = 64;
      low = -2 * grid;
      for (int k = 0; k < 3; k++) values[k].delete();
      for (int i = low; i <= -low; i++) begin
        values[0].push_back(triangle(real'(i) / grid));
        values[1].push_back(0.0);
        values[2].push_back(triangle(real'(i) / grid));
      end
      delta = 2.0 * half_spacing;
      for (int i = 0; i < NUM_CORR; i++)
        for (int k = 0; k < NUM_CORR; k++) root[i][k] = 0.0;
      root[CORR_E1][CORR_E1] = 1.0;
      root[CORR_L1][CORR_L1] = 1.0;
      root[CORR_P][CORR_P] = 1.0;
      root[CORR_VE][CORR_VE] = 1.0;
      root[CORR_VL][CORR_VL] = 1.0;
      bpsk = 1'b1;
    endfunction

    // Linear interpolation is exact: every corner lies on the grid
    function real value(int which, real x);
      real position;
      int index;
      real frac;
      position = x * real'(m * grid) - real'(low);
      if (position <= 0.0 || position >= real'(values[which].size() - 1)) return 0.0;
      index = $rtoi($floor(position));
      frac = position - real'(index);
      return values[which][index] + frac * (values[which][index + 1] - values[which][index]);
    endfunction

    // Seven correlations at a code error tau (replica minus signal, chips)
    function void correlations(real tau, real half_spacing, real ve_offset, output real r[NUM_CORR]);
      r[CORR_E1] = value(0, tau + half_spacing);
      r[CORR_E2] = value(1, tau + half_spacing);
      r[CORR_L1] = value(0, tau - half_spacing);
      r[CORR_L2] = value(1, tau - half_spacing);
      r[CORR_P] = value(2, tau);
      r[CORR_VE] = value(2, tau + ve_offset);
      r[CORR_VL] = value(2, tau - ve_offset);
    endfunction

    // Correlated complex noise with prompt variance sigma^2, drawn here
    function void draw_noise(real sigma, output real v[NOISE_PARTS]);
      real white_re[NUM_CORR];
      real white_im[NUM_CORR];
      for (int k = 0; k < NUM_CORR; k++) begin
        white_re[k] = gauss();
        white_im[k] = gauss();
      end
      for (int k = 0; k < NUM_CORR; k++) begin
        v[2 * k] = 0.0;
        v[2 * k + 1] = 0.0;
        for (int l = 0; l < NUM_CORR; l++) begin
          v[2 * k] += root[k][l] * white_re[l];
          v[2 * k + 1] += root[k][l] * white_im[l];
        end
        v[2 * k] *= sigma / $sqrt(2.0);
        v[2 * k + 1] *= sigma / $sqrt(2.0);
      end
    endfunction
  endclass

  // Rows of correlator noise written by the stimulus script
  class boc_noise_file;
    int fd;
    int rows_read;
    string path;

    function bit open(string file_path, output int trials, output int dumps);
      string word;
      path = file_path;
      rows_read = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("boc_noise_file: Error: cannot open %s", path);
        return 1'b0;
      end
      if ($fscanf(fd, "%s %d %d", word, trials, dumps) != 3 || word != "noise") begin
        $display("boc_noise_file: Error: bad header in %s", path);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit next(output real v[NOISE_PARTS]);
      int p[NOISE_PARTS];
      int n;
      n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d", p[0], p[1], p[2], p[3], p[4],
                  p[5], p[6], p[7], p[8], p[9], p[10], p[11], p[12], p[13]);
      if (n != NOISE_PARTS) begin
        $display("boc_noise_file: Error: %s ends after %0d rows", path, rows_read);
        return 1'b0;
      end
      foreach (p[k]) v[k] = real'(p[k]);
      rows_read++;
      return 1'b1;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // One channel's signal and replica at the dump level
  class boc_link;
    boc_shape shape;
    real      half_spacing;
    real      ve_chips;
    int       nsamp;
    real      input_power;
    real      amplitude;
    real      noise_sigma;
    real      code_rate_true;
    real      carrier_rate_true;
    bit       data;
    int       data_sign;

    // Errors at the last epoch sample: code is replica minus signal (chips),
    // carrier is signal minus replica (cycles)
    real      tau;
    real      phase;
    real      code_rate;
    real      carrier_rate;
    logic [31:0]        code_word;
    logic signed [31:0] carrier_word;
    longint unsigned    epoch;

    // Update waiting for its apply sample
    bit       pending;
    longint unsigned    apply_sample;
    real      pending_code_rate;
    real      pending_carrier_rate;
    real      pending_step;
    logic [31:0]        pending_code_word;
    logic signed [31:0] pending_carrier_word;
    int       apply_errors;

    function new(boc_shape shape, logic [31:0] spacing, int m, int nsamp, real input_power);
      this.shape = shape;
      half_spacing = real'(spacing) / TWO_32;
      ve_chips = real'(ve_offset_word(m)) / TWO_32;
      this.nsamp = nsamp;
      this.input_power = input_power;
      noise_sigma = $sqrt(real'(nsamp) * input_power * TABLE_POWER);
      data = 1'b0;
      data_sign = 1;
      pending = 1'b0;
      apply_errors = 0;
    endfunction

    static function logic [31:0] ve_offset_word(int m);
      return m < 2 ? 32'h8000_0000 : spt_pkg::ve_offset(1'b1, 4'(m));
    endfunction

    // Signal level, Doppler and the handover errors
    function void start(real cn0_dbhz, real doppler_hz, real tau0, real phase0, real freq_error_hz,
                        longint unsigned epoch0);
      set_cn0(cn0_dbhz);
      carrier_rate_true = doppler_hz / SAMPLE_RATE;
      code_rate_true = (CHIP_HZ + doppler_hz * CODE_PER_CARRIER) / SAMPLE_RATE;
      carrier_word = 32'($rtoi((doppler_hz + freq_error_hz) / SAMPLE_RATE * TWO_32));
      code_word = 32'($rtoi((CHIP_HZ + (doppler_hz + freq_error_hz) * CODE_PER_CARRIER)
                            / SAMPLE_RATE * TWO_32));
      carrier_rate = real'(carrier_word) / TWO_32;
      code_rate = real'(code_word) / TWO_32;
      tau = tau0;
      phase = phase0;
      epoch = epoch0;
      pending = 1'b0;
    endfunction

    function void set_cn0(real cn0_dbhz);
      amplitude = real'(nsamp) * $sqrt($pow(10.0, cn0_dbhz / 10.0) * input_power / SAMPLE_RATE)
                  * TABLE_GAIN;
    endfunction

    // Apply sample of an update: the first sample of its apply block, 513 to 1,024 after E
    function bit apply_at(logic [BLOCK_TAG_W-1:0] block, output longint unsigned at);
      logic [BLOCK_TAG_W-1:0] epoch_block;
      epoch_block = BLOCK_TAG_W'(epoch >> OFFSET_W);
      at = ((epoch >> OFFSET_W) + longint'(block - epoch_block)) << OFFSET_W;
      return at >= epoch + 513 && at <= epoch + 1024;
    endfunction

    // Take an NCO update as the engine would
    function void take_update(nco_upd_t upd);
      if (!apply_at(upd.apply_block, apply_sample)) begin
        apply_errors++;
        apply_sample = epoch + 1024;
      end
      pending = 1'b1;
      pending_code_word = upd.code_rate;
      pending_carrier_word = upd.carrier_rate;
      pending_code_rate = real'(upd.code_rate) / TWO_32;
      pending_carrier_rate = real'(upd.carrier_rate) / TWO_32;
      pending_step = real'(upd.code_step) / TWO_32;
    endfunction

    // Take real rates (chips and cycles per sample times 2^32) of the reference loop
    function void take_real(real code_rate_scaled, real carrier_rate_scaled);
      apply_sample = ((epoch >> OFFSET_W) + 2) << OFFSET_W;
      pending = 1'b1;
      pending_code_rate = code_rate_scaled / TWO_32;
      pending_carrier_rate = carrier_rate_scaled / TWO_32;
      pending_code_word = 32'($rtoi(code_rate_scaled));
      pending_carrier_word = 32'($rtoi(carrier_rate_scaled));
      pending_step = 0.0;
    endfunction

    // Add one stretch of constant rates to the correlations
    function void integrate(int length, inout real acc[NOISE_PARTS]);
      real code_drift;
      real carrier_drift;
      real tau_mid;
      real phase_mid;
      real gain;
      real r[NUM_CORR];
      if (length <= 0) return;
      code_drift = code_rate - code_rate_true;
      carrier_drift = carrier_rate_true - carrier_rate;
      tau_mid = tau + code_drift * real'(length) / 2.0;
      phase_mid = phase + carrier_drift * real'(length) / 2.0;
      gain = real'(length) / real'(nsamp) * sinc(carrier_drift * real'(length));
      shape.correlations(tau_mid, half_spacing, ve_chips, r);
      for (int k = 0; k < NUM_CORR; k++) begin
        acc[2 * k] += gain * r[k] * $cos(2.0 * PI * phase_mid);
        acc[2 * k + 1] += gain * r[k] * $sin(2.0 * PI * phase_mid);
      end
      tau += code_drift * real'(length);
      phase += carrier_drift * real'(length);
    endfunction

    // Correlations of the next dump, noise added, with any update applied on the way
    function void next_dump(real noise[NOISE_PARTS], output real acc[NOISE_PARTS]);
      int head;
      foreach (acc[k]) acc[k] = 0.0;
      head = nsamp;
      if (pending && apply_sample < epoch + longint'(nsamp)) head = int'(apply_sample - epoch);
      integrate(head, acc);
      if (pending && head < nsamp) begin
        code_rate = pending_code_rate;
        carrier_rate = pending_carrier_rate;
        code_word = pending_code_word;
        carrier_word = pending_carrier_word;
        tau += pending_step;
        pending = 1'b0;
        integrate(nsamp - head, acc);
      end
      phase -= $floor(phase + 0.5);
      foreach (acc[k]) acc[k] = acc[k] * amplitude * real'(data_sign) + noise[k];
      epoch += longint'(nsamp);
    endfunction

    // Dump record of these correlations
    function dump_rec_t make_dump(int channel, logic [7:0] tag, logic [3:0] gen,
                                  real acc[NOISE_PARTS]);
      dump_rec_t rec;
      rec = '0;
      rec.kind = REC_DUMP;
      rec.channel = CHANNEL_W'(channel);
      rec.session = tag;
      rec.gen = gen;
      rec.sample = SAMPLE_TAG_W'(epoch);
      rec.code_rate = code_word;
      rec.carrier_rate = carrier_word;
      for (int k = 0; k < NUM_CORR; k++)
        rec.acc[k] = '{re: to_acc(acc[2 * k]), im: to_acc(acc[2 * k + 1])};
      rec.nsamp = NSAMP_W'(nsamp);
      rec.power_ref = POWER_W'($rtoi(512.0 * 256.0 * input_power));
      return rec;
    endfunction
  endclass

  // Settings of one sine-BOC channel
  class boc_plan;
    int  m;
    real delta;
    bit  bpsk;
    bit  pilot;
    real integration;
    int  kappa_pull;
    int  kappa_track;
    int  kappa_step;
    real pll_bandwidth;
    real fll_bandwidth_wide;
    real dll_bandwidth_wide;
    real dll_bandwidth_track;
    int  dll_order_wide;
    int  sig_thr;
    int  avg_shift;
    int  slip_shift;
    int  lock_on;
    int  lock_off;
    int  pli_thr;
    int  window;
    int  settle;
    int  energy_thr;
    int  wd_thr;
    int  wd_limit;
    int  slip_thr;
    int  rec_step;
    int  rec_count;
    int  dwell;
    int  max_fail;
    int  wait_dumps;
    int  lock_hold;
    int  ramp_hold;
    int  cn0_floor;
    int  nbw;

    function new(int m = 2, real delta = 0.2);
      this.m = m;
      this.delta = delta;
      bpsk = 1'b0;
      pilot = 1'b1;
      integration = 1.0e-3;
      kappa_pull = 0;
      kappa_track = 77;
      kappa_step = 8;
      pll_bandwidth = 15.0;
      fll_bandwidth_wide = 0.0;
      dll_bandwidth_wide = 4.0;
      dll_bandwidth_track = 2.0;
      dll_order_wide = 2;
      sig_thr = 40;
      avg_shift = 2;
      slip_shift = 0;
      lock_on = 4;
      lock_off = 8;
      pli_thr = 5243;
      window = 0;
      settle = 4;
      energy_thr = m == 2 ? 3 : m == 4 ? 1 : 0;
      wd_thr = m <= 4 ? 16 : m == 6 ? 20 : 24;
      wd_limit = 6;
      slip_thr = 255;
      cn0_floor = 0;
      wait_dumps = 30;
      lock_hold = 20;
      ramp_hold = 10;
      dwell = 4;
      max_fail = 3;
      nbw = 4096;
      fit_sweep();
    endfunction

    function logic [31:0] spacing_word();
      return 32'($rtoi(delta / 2.0 * TWO_32 + 0.5));
    endfunction

    // Widest sweep step under the PCF half-width at the pull-in kappa, and enough offsets for 3 chips
    function void fit_sweep();
      rec_step = (65536 * (256 - kappa_pull) - 1) / (m * (512 - kappa_pull));
      if (rec_step > 13108) rec_step = 13108;
      rec_count = (3 * 65536 + rec_step - 1) / rec_step + 1;
    endfunction

    // The commit rules of the registers, so that the stimulus stays legal
    function string illegal();
      longint spacing;
      spacing = longint'(spacing_word());
      if (bpsk) return "";
      if (m < 2 || m > 12 || m % 2 != 0) return "M";
      for (int i = 0; i < 2; i++) begin
        int k;
        k = i == 0 ? kappa_pull : kappa_track;
        if (longint'(m) * spacing * longint'(512 - k) >= (64'd1 << 32) * longint'(256 - k))
          return $sformatf("spacing outside the PCF main peak at kappa %0d", k);
      end
      if (longint'(m) * longint'(rec_step) * longint'(512 - kappa_pull)
          >= 65536 * longint'(256 - kappa_pull))
        return "recovery step wider than the PCF half-width";
      if (longint'(rec_count - 1) * longint'(rec_step) < 3 * 65536) return "sweep under 3 chips";
      if (longint'(rec_count - 1) * longint'(rec_step) >= 4 * 65536) return "sweep of 4 chips or more";
      if (settle < (1 << avg_shift)) return "SETTLE below 2^AVG_SHIFT";
      return "";
    endfunction

    // Loop coefficients for integration time T in the filters' own units. The PLL is the
    // standard third-order loop (w0 = BL / 0.7845, a3 = 1.1, b3 = 2.4) with an optional
    // second-order FLL assist, and the DLL is second order (w0 = BL / 0.53, a2 = 1.414) or
    // carrier-aided first order (w0 = 4 BL), each integrator taken by the rectangular rule
    // over one dump. A phase error of one cycle is
    // 2^16 and one unit of crate is fs / 2^32 Hz, with the filter states 2^24 above crate, so
    // PLL_K1 = b3 w0 2^40 / fs, PLL_K2 = T a3 w0^2 2^40 / fs, PLL_K3 = T^2 w0^3 2^40 / fs,
    // FLL_K1 = a2 w0 2^40 / fs and FLL_K2 = T w0^2 2^40 / fs (fe is the phase change over one
    // dump). D is 2^15 times the normalized discriminator, whose slope inside the main peak
    // is G = 2 / (2w - Delta) per chip (1 / (1 - Delta / 2) for BPSK-R), so
    // DLL_K1 = a2 w0 2^41 / (G fs) and DLL_K2 = T w0^2 2^41 / (G fs), or DLL_K1 = w0 2^41 / (G fs)
    // in first order.
    function void loop_coefficients(real dll_bandwidth, real fll_bandwidth, int kappa, int dll_order,
                                    output logic [31:0] coefs[NUM_COEF]);
      real scale;
      real pll;
      real fll;
      real dll;
      real gain;
      scale = (2.0 ** 40) / SAMPLE_RATE;
      pll = pll_bandwidth / 0.7845;
      fll = fll_bandwidth / 0.53;
      dll = dll_bandwidth / 0.53;
      gain = bpsk ? 1.0 / (1.0 - delta / 2.0) : pcf_gain(m, real'(kappa) / 256.0, delta);
      coefs[COEF_PLL_K1] = coef_word(2.4 * pll * scale);
      coefs[COEF_PLL_K2] = coef_word(integration * 1.1 * pll * pll * scale);
      coefs[COEF_PLL_K3] = coef_word(integration * integration * pll * pll * pll * scale);
      coefs[COEF_FLL_K1] = coef_word(1.414 * fll * scale);
      coefs[COEF_FLL_K2] = coef_word(integration * fll * fll * scale);
      if (dll_order == 1) begin
        coefs[COEF_DLL_K1] = coef_word(4.0 * dll_bandwidth * 2.0 * scale / gain);
        coefs[COEF_DLL_K2] = 32'h0;
      end else begin
        coefs[COEF_DLL_K1] = coef_word(1.414 * dll * 2.0 * scale / gain);
        coefs[COEF_DLL_K2] = coef_word(integration * dll * dll * 2.0 * scale / gain);
      end
    endfunction

    // Program a configuration bank
    function void apply(lp_bank_cfg bank);
      logic [31:0] coefs[NUM_COEF];
      bank.pilot = pilot;
      bank.mode_word = bpsk ? {24'h0, 4'h0, 2'b00, pilot, 1'b0} : {24'h0, 4'(m), 2'b00, pilot, 1'b1};
      bank.code_word = {2'b00, 14'd4092, 2'b00, 14'd4092};
      bank.integ_word = {4'h0, 12'd0, 8'd1, 8'd1};
      bank.spacing = spacing_word();
      bank.code_nominal = 32'($rtoi(CHIP_HZ / SAMPLE_RATE * TWO_32));
      bank.aid_word = {8'h0, 24'($rtoi(TWO_24 * CODE_PER_CARRIER + 0.5))};
      bank.kappa_word = {8'h0, 8'(kappa_step), 8'(kappa_track), 8'(kappa_pull)};
      bank.sig_thr = 8'(sig_thr);
      bank.avg_shift = 4'(avg_shift);
      bank.slip_shift = 4'(slip_shift);
      bank.lock_on = 8'(lock_on);
      bank.lock_off = 8'(lock_off);
      bank.pli_thr = 16'(pli_thr);
      bank.mon1_upper = {8'(settle), 8'(window), 16'h0};
      bank.energy_thr = 8'(energy_thr);
      bank.wd_thr = 8'(wd_thr);
      bank.wd_limit = 8'(wd_limit);
      bank.slip_thr = 8'(slip_thr);
      bank.rec_step = 16'(rec_step);
      bank.rec_count = 8'(rec_count);
      bank.dwell = 4'(dwell);
      bank.max_fail = 4'(max_fail);
      bank.wait_dumps = 8'(wait_dumps);
      bank.lock_hold = 8'(lock_hold);
      bank.ramp_hold = 8'(ramp_hold);
      bank.cn0_floor = 8'(cn0_floor);
      bank.nbw = 16'(nbw);
      bank.mon3_upper = 16'h0;
      loop_coefficients(dll_bandwidth_wide, fll_bandwidth_wide, kappa_pull, dll_order_wide, coefs);
      foreach (coefs[k]) bank.wide[k] = coefs[k];
      loop_coefficients(dll_bandwidth_track, 0.0, kappa_track, 2, coefs);
      foreach (coefs[k]) bank.track[k] = coefs[k];
    endfunction
  endclass

  // The loop filters of one channel in double precision, without the monitor
  class boc_float_loop;
    real coef[NUM_COEF];
    real kappa;
    real nominal;
    real aid_scale;
    bit  pilot;
    bit  first;
    real w1;
    real w2;
    real dll;
    real theta_prev;

    function new(lp_bank_cfg bank, int kappa_word);
      foreach (coef[k]) coef[k] = coef_value(bank.track[k]);
      kappa = real'(kappa_word) / 256.0;
      nominal = real'(bank.code_nominal);
      aid_scale = real'(bank.aid_word[23:0]);
      pilot = bank.pilot;
      first = 1'b1;
    endfunction

    static function real magnitude(real re, real im);
      return $sqrt(re * re + im * im);
    endfunction

    // R = max(0, |a| + |b| - (1 + k) |c|) with a = (k z1 + z2) / 2, b = (z1 + k z2) / 2, c = (z1 + z2) / 2
    function real pcf(real re1, real im1, real re2, real im2);
      real r;
      r = magnitude(kappa * re1 + re2, kappa * im1 + im2) / 2.0
          + magnitude(re1 + kappa * re2, im1 + kappa * im2) / 2.0
          - (1.0 + kappa) * magnitude(re1 + re2, im1 + im2) / 2.0;
      return r < 0.0 ? 0.0 : r;
    endfunction

    static function real fold(real a, real half);
      while (a >= half) a -= 2.0 * half;
      while (a < -half) a += 2.0 * half;
      return a;
    endfunction

    // One dump; rates out in chips and cycles per sample times 2^32
    function void update(real acc[NOISE_PARTS], real carrier_in, output real code_rate,
                         output real carrier_rate);
      real early;
      real late;
      real disc;
      real theta;
      real pe;
      real fe;
      real aid;
      early = pcf(acc[2 * CORR_E1], acc[2 * CORR_E1 + 1], acc[2 * CORR_E2], acc[2 * CORR_E2 + 1]);
      late = pcf(acc[2 * CORR_L1], acc[2 * CORR_L1 + 1], acc[2 * CORR_L2], acc[2 * CORR_L2 + 1]);
      disc = early + late > 0.0 ? TWO_15 * (early - late) / (early + late) : 0.0;
      if (disc > 32767.0) disc = 32767.0;
      if (disc < -32767.0) disc = -32767.0;

      // Carrier discriminators in cycles times 2^16
      theta = $atan2(acc[2 * CORR_P + 1], acc[2 * CORR_P]) / (2.0 * PI) * TWO_16;
      pe = pilot ? theta : fold(theta, TWO_16 / 4.0);
      fe = first ? 0.0 : fold(theta - theta_prev, pilot ? TWO_16 / 2.0 : TWO_16 / 4.0);
      theta_prev = theta;

      // Filters of the specification, without truncation
      if (first) begin
        w1 = carrier_in * TWO_24;
        w2 = 0.0;
        dll = 0.0;
        first = 1'b0;
      end
      w2 += coef[COEF_PLL_K3] * pe + coef[COEF_FLL_K2] * fe;
      w1 += w2 + coef[COEF_PLL_K2] * pe + coef[COEF_FLL_K1] * fe;
      carrier_rate = (w1 + coef[COEF_PLL_K1] * pe) / TWO_24;
      aid = carrier_rate * aid_scale / TWO_24;
      dll += coef[COEF_DLL_K2] * disc;
      code_rate = nominal + aid + (dll + coef[COEF_DLL_K1] * disc) / TWO_24;
    endfunction
  endclass

endpackage
