// Loop processor and lock monitor reference model

package spt_lp_model_pkg;
  import spt_pkg::*;

  // Word indices inside a configuration bank (register offset / 4)
  localparam int unsigned LPW_MODE = CH_MODE / 4;
  localparam int unsigned LPW_CODE_NOMINAL = CH_CODE_NOMINAL / 4;
  localparam int unsigned LPW_AID = CH_AID / 4;
  localparam int unsigned LPW_MON0 = CH_MON0 / 4;
  localparam int unsigned LPW_MON1 = CH_MON1 / 4;
  localparam int unsigned LPW_COEF_TRACK = CH_COEF_TRACK / 4;
  localparam int unsigned LPW_COEF_WIDE = CH_COEF_WIDE / 4;

  localparam longint unsigned CN0_SAMPLE_RATE = 38400000;
  localparam int CN0_SCALE = 771;
  localparam int unsigned COUNT_MAX = 255;

  typedef logic [CFG_WORDS-1:0][31:0] lp_bank_t;

  // Intermediate values of the last processed dump, for messages
  typedef struct {
    logic [MAG_W-1:0]           mag_early;
    logic [MAG_W-1:0]           mag_late;
    logic [MAG_W-1:0]           mag_prompt;
    logic signed [ANGLE_W-1:0]  theta;
    logic signed [15:0]         disc_code;
    logic signed [15:0]         phase_err;
    logic signed [15:0]         freq_err;
    longint unsigned            noise_floor;
    longint                     prompt_avg;
    logic [23:0]                pli;
    bit                         present;
    bit                         first;
    bit                         tracking_set;
    longint                     w1;
    longint                     w2;
    longint                     dll;
  } lp_trace_t;

  // Vectoring CORDIC: magnitude (gain 1.6468) and angle in cycles times 2^16
  function automatic void cordic(input logic signed [ACC_W-1:0] a,
                                 input logic signed [ACC_W-1:0] b,
                                 output logic [MAG_W-1:0] mag,
                                 output logic signed [ANGLE_W-1:0] angle);
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic signed [CORDIC_W-1:0] x_next;
    logic signed [CORDIC_W-1:0] y_next;
    logic [ANGLE_W-1:0] z;

    // Fold the left half plane
    if (a < 0) begin
      x = -(CORDIC_W'(a) <<< 2);
      y = -(CORDIC_W'(b) <<< 2);
      z = 16'h8000;
    end else begin
      x = CORDIC_W'(a) <<< 2;
      y = CORDIC_W'(b) <<< 2;
      z = 16'h0000;
    end

    // Rotate towards the real axis
    for (int i = 0; i < CORDIC_ITER; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + CORDIC_ATAN[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - CORDIC_ATAN[i];
      end
      x = x_next;
      y = y_next;
    end

    mag = MAG_W'(x >>> 2);
    angle = z;
  endfunction

  // Leading-one logarithm L(x) = 256 e + f, 0 for x = 0
  function automatic int unsigned log_code(input longint unsigned x);
    int unsigned e;
    longint unsigned f;
    if (x == 0) return 0;
    e = 0;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      if (x[bit_index]) begin
        e = bit_index;
        break;
      end
    end
    if (e >= 8) f = (x >> (e - 8)) & 64'hFF;
    else f = (x << (8 - e)) & 64'hFF;
    return 256 * e + int'(f);
  endfunction

  // Normalized early-minus-late discriminator, 2^15 = (e - l) / (e + l) of 1
  function automatic logic signed [15:0] code_disc(input logic [MAG_W-1:0] e,
                                                   input logic [MAG_W-1:0] l);
    longint num;
    longint den;
    longint quotient;
    num = longint'(e) - longint'(l);
    den = longint'(e) + longint'(l);
    if (den == 0) return 16'sd0;
    quotient = ((num < 0 ? -num : num) << 15) / den;
    if (quotient > 32767) quotient = 32767;
    return 16'(num < 0 ? -quotient : quotient);
  endfunction

  // Costas fold w(a) onto a half cycle
  function automatic logic signed [15:0] costas_fold(input logic signed [15:0] a);
    if (a >= 16384) return 16'(int'(a) - 32768);
    if (a < -16384) return 16'(int'(a) + 32768);
    return a;
  endfunction

  // Filter term T(c, x) = (m * x) << s, 64 bits signed, unsigned mantissa
  function automatic longint coef_term(input logic [31:0] coef, input logic signed [15:0] x);
    coef_t word;
    longint product;
    word = coef[20:0];
    product = longint'(word.mant) * longint'(x);
    return product << word.shift;
  endfunction

  // Per-channel state
  class spt_lp_chan;
    lp_bank_t         bank[2];

    logic [SESSION_W-1:0] tag;
    bit                   running;
    logic [GEN_W-1:0]     session_gen;

    bit                   first;
    logic signed [15:0]   theta_prev;
    longint               w1;
    longint               w2;
    longint               dll;

    longint               prompt_avg;
    logic [23:0]          pli;
    int unsigned          code_present_count;
    int unsigned          code_absent_count;
    bit                   code_lock;
    int unsigned          carrier_present_count;
    int unsigned          carrier_absent_count;
    bit                   carrier_lock;
    logic [15:0]          cn0;
    bit                   saturation;

    function new();
      bank[0] = '0;
      bank[1] = '0;
      tag = '0;
      running = 1'b0;
      session_gen = '0;
      first = 1'b1;
      theta_prev = '0;
      w1 = 0;
      w2 = 0;
      dll = 0;
      prompt_avg = 0;
      pli = '0;
      code_present_count = 0;
      code_absent_count = 0;
      code_lock = 1'b0;
      carrier_present_count = 0;
      carrier_absent_count = 0;
      carrier_lock = 1'b0;
      cn0 = '0;
      saturation = 1'b0;
    endfunction
  endclass

  // One object models the loop processor of the whole block:
  //   spt_lp_model lp = new(64);
  //   lp.cfg_write(channel, bank, word, data)  word 0..22 (register offset / 4) of a bank
  //   lp.session(channel, tag, running, gen)   session event from the registers
  //   lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec)
  // Calls act in the order they are made, and only the order of one channel's
  // calls matters. A record of a stale session or an idle channel gives no output.
  // Record loss is left 0, because the stream unit sets it.
  class spt_lp_model;
    int num_channels;
    spt_lp_chan chan[];
    lp_trace_t last;

    // A new session clears the lock counters, locks, C/N0 and the saturation
    // bit. Clearing either can be switched off to diagnose a mismatch.
    bit session_clears_monitor;
    bit session_clears_saturation;

    function new(int channels = 64);
      num_channels = channels;
      session_clears_monitor = 1'b1;
      session_clears_saturation = 1'b1;
      reset();
    endfunction

    // State after rst_n: every channel idle, session 0, monitor cleared
    function void reset();
      chan = new[num_channels];
      foreach (chan[c]) chan[c] = new();
    endfunction

    // Configuration word 0..22 (register offset 0x00..0x58 / 4) of a bank
    function void cfg_write(int channel, bit bank, int word, logic [31:0] data);
      if (channel < 0 || channel >= num_channels || word < 0 || word >= CFG_WORDS) begin
        $error("spt_lp_model: cfg_write out of range (channel %0d word %0d)", channel, word);
        return;
      end
      chan[channel].bank[bank][word] = data;
    endfunction

    function logic [31:0] cfg_read(int channel, bit bank, int word);
      return chan[channel].bank[bank][word];
    endfunction

    // Session event; a new tag starts a new session, whose first dump seeds the loops
    function void session(int channel, logic [SESSION_W-1:0] tag, bit running,
                          logic [GEN_W-1:0] gen);
      spt_lp_chan ch = chan[channel];
      if (tag != ch.tag || (running && !ch.running)) begin
        ch.first = 1'b1;
        if (session_clears_monitor) begin
          ch.code_present_count = 0;
          ch.code_absent_count = 0;
          ch.code_lock = 1'b0;
          ch.carrier_present_count = 0;
          ch.carrier_absent_count = 0;
          ch.carrier_lock = 1'b0;
          ch.cn0 = '0;
          if (session_clears_saturation) ch.saturation = 1'b0;
        end
      end
      ch.tag = tag;
      ch.running = running;
      ch.session_gen = gen;
    endfunction

    // True when the record belongs to the channel's current, running session
    function bit accepts(dump_rec_t rec);
      spt_lp_chan ch = chan[rec.channel];
      return ch.running && rec.session == ch.tag;
    endfunction

    function bit code_lock(int channel);
      return chan[channel].code_lock;
    endfunction

    function bit carrier_lock(int channel);
      return chan[channel].carrier_lock;
    endfunction

    function logic [15:0] cn0(int channel);
      return chan[channel].cn0;
    endfunction

    // Process one record from an engine
    function void process(input dump_rec_t rec,
                          output bit has_upd, output nco_upd_t upd,
                          output bit has_stat, output lp_status_t stat,
                          output bit has_rec, output meas_rec_t mrec);
      has_upd = 1'b0;
      has_stat = 1'b0;
      has_rec = 1'b0;
      upd = '0;
      stat = '0;
      mrec = '0;
      if (int'(rec.channel) >= num_channels) begin
        $error("spt_lp_model: record of channel %0d beyond %0d channels", rec.channel, num_channels);
        return;
      end
      if (!accepts(rec)) return;
      if (rec.kind == REC_DUMP) begin
        process_dump(rec, upd, stat);
        has_upd = 1'b1;
        has_stat = 1'b1;
      end else begin
        complete_marker(rec, mrec);
        has_rec = 1'b1;
      end
    endfunction

    // Measurement record from a marker and the monitor state as it stands
    function void complete_marker(input dump_rec_t rec, output meas_rec_t mrec);
      spt_lp_chan ch = chan[rec.channel];
      lp_bank_t cfg = ch.bank[rec.gen[0]];
      mrec = '0;
      mrec.channel = rec.channel;
      mrec.session = rec.session;
      mrec.gen = rec.gen;
      mrec.sample = rec.sample;
      mrec.code_chip = rec.code_chip;
      mrec.code_frac = rec.code_frac;
      mrec.sec_index = rec.sec_index;
      mrec.carrier_phase = rec.carrier_phase;
      mrec.carrier_cycles = rec.carrier_cycles;
      mrec.carrier_rate = rec.carrier_rate;
      mrec.code_rate = rec.code_rate;
      mrec.corr_count = rec.corr_count;
      mrec.cn0 = ch.cn0;
      mrec.flags[FLAG_CODE_LOCK] = ch.code_lock;
      mrec.flags[FLAG_CARRIER_LOCK] = ch.carrier_lock;
      mrec.flags[FLAG_SATURATION] = ch.saturation;
      mrec.flags[FLAG_PILOT] = cfg[LPW_MODE][1];
      ch.saturation = 1'b0;
    endfunction

    // Discriminators, monitor, filters and the NCO update of one dump
    function void process_dump(input dump_rec_t rec, output nco_upd_t upd,
                               output lp_status_t stat);
      spt_lp_chan ch = chan[rec.channel];
      lp_bank_t cfg = ch.bank[rec.gen[0]];
      logic [MAG_W-1:0] mag_e;
      logic [MAG_W-1:0] mag_l;
      logic [MAG_W-1:0] mag_p;
      logic signed [ANGLE_W-1:0] angle_e;
      logic signed [ANGLE_W-1:0] angle_l;
      logic signed [ANGLE_W-1:0] theta;
      logic signed [15:0] disc;
      logic signed [15:0] pe;
      logic signed [15:0] fe;
      logic signed [15:0] theta_diff;
      bit pilot;
      logic [3:0] avg_shift;
      logic [7:0] sig_thr;
      logic [7:0] lock_on;
      logic [7:0] lock_off;
      logic [15:0] pli_thr;
      longint unsigned pw;
      longint unsigned nf;
      logic signed [79:0] lhs;
      logic signed [79:0] rhs;
      bit present;
      logic [23:0] pe_abs;
      logic signed [24:0] pli_diff;
      bit phase_good;
      longint sig;
      int q;
      longint cn0_wide;
      int unsigned coef_base;
      logic signed [31:0] crate;
      logic signed [31:0] aid;
      logic [31:0] rate;
      logic signed [47:0] aid_product;
      longint dll_sum;

      pilot = cfg[LPW_MODE][1];
      sig_thr = cfg[LPW_MON0][7:0];
      avg_shift = cfg[LPW_MON0][11:8];
      lock_on = cfg[LPW_MON0][23:16];
      lock_off = cfg[LPW_MON0][31:24];
      pli_thr = cfg[LPW_MON1][15:0];

      // Magnitudes and angle
      cordic(rec.acc[CORR_E1].re, rec.acc[CORR_E1].im, mag_e, angle_e);
      cordic(rec.acc[CORR_L1].re, rec.acc[CORR_L1].im, mag_l, angle_l);
      cordic(rec.acc[CORR_P].re, rec.acc[CORR_P].im, mag_p, theta);

      // Code discriminator
      disc = code_disc(mag_e, mag_l);

      // Carrier discriminators
      pe = pilot ? theta : costas_fold(theta);
      if (ch.first) begin
        fe = 16'sd0;
      end else begin
        theta_diff = theta - ch.theta_prev;
        fe = pilot ? theta_diff : costas_fold(theta_diff);
      end
      ch.theta_prev = theta;

      // Prompt power and noise floor
      pw = longint'(mag_p) * longint'(mag_p);
      nf = (longint'(rec.nsamp) * longint'(rec.power_ref) * NOISE_GAIN) >> NOISE_SHIFT;
      if (ch.first) ch.prompt_avg = longint'(pw);
      else ch.prompt_avg = ch.prompt_avg + ((longint'(pw) - ch.prompt_avg) >>> avg_shift);

      // Signal presence and code lock
      lhs = 80'(ch.prompt_avg) * 16;
      rhs = 80'(sig_thr) * 80'(nf);
      present = lhs > rhs;
      if (present) begin
        ch.code_absent_count = 0;
        if (ch.code_present_count < COUNT_MAX) ch.code_present_count++;
        if (ch.code_present_count >= lock_on) ch.code_lock = 1'b1;
      end else begin
        ch.code_present_count = 0;
        if (ch.code_absent_count < COUNT_MAX) ch.code_absent_count++;
        if (ch.code_absent_count >= lock_off) ch.code_lock = 1'b0;
      end

      // Phase-lock indicator and carrier lock
      pe_abs = 24'(pe < 0 ? -int'(pe) : int'(pe)) << 8;
      if (ch.first) begin
        ch.pli = pe_abs;
      end else begin
        pli_diff = $signed({1'b0, pe_abs}) - $signed({1'b0, ch.pli});
        ch.pli = ch.pli + 24'(pli_diff >>> avg_shift);
      end
      phase_good = ch.code_lock && (ch.pli < {pli_thr, 8'h00});
      if (phase_good) begin
        ch.carrier_absent_count = 0;
        if (ch.carrier_present_count < COUNT_MAX) ch.carrier_present_count++;
        if (ch.carrier_present_count >= lock_on) ch.carrier_lock = 1'b1;
      end else begin
        ch.carrier_present_count = 0;
        if (ch.carrier_absent_count < COUNT_MAX) ch.carrier_absent_count++;
        if (ch.carrier_absent_count >= lock_off) ch.carrier_lock = 1'b0;
      end
      if (!ch.code_lock) ch.carrier_lock = 1'b0;

      // Carrier-to-noise density
      sig = ch.prompt_avg - longint'(nf);
      if (sig <= 0 || nf == 0) begin
        ch.cn0 = '0;
      end else begin
        q = int'(log_code(longint'(sig))) - int'(log_code(nf)) + int'(log_code(CN0_SAMPLE_RATE))
            - int'(log_code(longint'(rec.nsamp)));
        cn0_wide = (longint'(q) * CN0_SCALE) >>> 8;
        if (cn0_wide < 0) cn0_wide = 0;
        if (cn0_wide > 65535) cn0_wide = 65535;
        ch.cn0 = 16'(cn0_wide);
      end

      // Saturation since the previous record
      if (rec.sat != '0) ch.saturation = 1'b1;

      // Loop filters with the set chosen by carrier lock
      coef_base = ch.carrier_lock ? LPW_COEF_TRACK : LPW_COEF_WIDE;
      if (ch.first) begin
        ch.w1 = longint'(rec.carrier_rate) <<< 24;
        ch.w2 = 0;
        ch.dll = 0;
      end
      ch.w2 = ch.w2 + coef_term(cfg[coef_base + int'(COEF_PLL_K3)], pe)
            + coef_term(cfg[coef_base + int'(COEF_FLL_K2)], fe);
      ch.w1 = ch.w1 + ch.w2 + coef_term(cfg[coef_base + int'(COEF_PLL_K2)], pe)
            + coef_term(cfg[coef_base + int'(COEF_FLL_K1)], fe);
      crate = 32'((ch.w1 + coef_term(cfg[coef_base + int'(COEF_PLL_K1)], pe)) >>> 24);
      aid_product = 48'(longint'(crate) * longint'(cfg[LPW_AID][15:0]));
      aid = 32'(aid_product >>> 24);
      ch.dll = ch.dll + coef_term(cfg[coef_base + int'(COEF_DLL_K2)], disc);
      dll_sum = ch.dll + coef_term(cfg[coef_base + int'(COEF_DLL_K1)], disc);
      rate = cfg[LPW_CODE_NOMINAL] + aid + 32'(dll_sum >>> 24);

      // Trace for messages
      last.mag_early = mag_e;
      last.mag_late = mag_l;
      last.mag_prompt = mag_p;
      last.theta = theta;
      last.disc_code = disc;
      last.phase_err = pe;
      last.freq_err = fe;
      last.noise_floor = nf;
      last.prompt_avg = ch.prompt_avg;
      last.pli = ch.pli;
      last.present = present;
      last.first = ch.first;
      last.tracking_set = ch.carrier_lock;
      last.w1 = ch.w1;
      last.w2 = ch.w2;
      last.dll = ch.dll;
      ch.first = 1'b0;

      // NCO update two blocks after the epoch sample
      upd = '0;
      upd.slot = rec.channel[SLOT_W-1:0];
      upd.session = rec.session;
      upd.apply_block = rec.sample[SAMPLE_TAG_W-1:OFFSET_W] + 32'd2;
      upd.code_rate = rate;
      upd.carrier_rate = crate;
      upd.code_step = '0;

      // Status to the registers
      stat = '0;
      stat.channel = rec.channel;
      stat.session = rec.session;
      stat.gen = rec.gen;
      stat.code_lock = ch.code_lock;
      stat.carrier_lock = ch.carrier_lock;
      stat.cn0 = ch.cn0;
    endfunction

    function string trace_string();
      return $sformatf({"E=%0d L=%0d P=%0d theta=%0d D=%0d pe=%0d fe=%0d nf=%0d pp=%0d ",
                        "pli=%0d present=%0b first=%0b track=%0b w1=%0d w2=%0d dll=%0d"},
                       last.mag_early, last.mag_late, last.mag_prompt, last.theta,
                       last.disc_code, last.phase_err, last.freq_err, last.noise_floor,
                       last.prompt_avg, last.pli, last.present, last.first,
                       last.tracking_set, last.w1, last.w2, last.dll);
    endfunction
  endclass

endpackage
