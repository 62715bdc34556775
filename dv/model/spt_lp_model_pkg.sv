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
  localparam int unsigned LPW_KAPPA = CH_KAPPA / 4;
  localparam int unsigned LPW_MON2 = CFG_WORDS;
  localparam int unsigned LPW_REC0 = CFG_WORDS + 1;
  localparam int unsigned LPW_REC1 = CFG_WORDS + 2;
  localparam int unsigned LPW_MON3 = CFG_WORDS + 3;

  // Configuration words of a bank, MON3 (word 26) included
  localparam int unsigned LP_CFG_WORDS = CFG_WORDS + 4;

  // Noise floor: NBW is Q4.12, so the shift grows by 12
  localparam int unsigned NOISE_NBW_SHIFT = NOISE_SHIFT + 12;

  localparam longint unsigned CN0_SAMPLE_RATE = 38400000;
  localparam int CN0_SCALE = 771;
  localparam int unsigned COUNT_MAX = 255;
  localparam longint unsigned LOCK_TIME_MAX = 64'hFFFF_FFFF;

  // First recovery offset, -1.5 chips in chips times 2^32
  localparam longint REC_FIRST_OFFSET = -64'sd6442450944;

  typedef logic [LP_CFG_WORDS-1:0][31:0] lp_bank_t;

  // Counts and clean bit of one sine-BOC monitor test
  typedef struct {
    int unsigned fail;
    int unsigned pass;
    bit          clean;
  } test_count_t;

  // Where a sine-BOC channel stands in its recovery sequence
  typedef enum int {
    REC_TRACK,
    REC_STEP_SKIP,
    REC_DWELL,
    REC_MOVE_SKIP1,
    REC_MOVE_SKIP2
  } rec_phase_e;

  // What started a recovery
  typedef enum int {
    TRIGGER_NONE,
    TRIGGER_WAIT,
    TRIGGER_LOST,
    TRIGGER_ENERGY,
    TRIGGER_WATCHDOG
  } rec_trigger_e;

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
    logic [31:0]                pcf_early;
    logic [31:0]                pcf_late;
    logic [7:0]                 kappa;
    longint                     energy;
    longint                     energy_avg;
    longint                     early_avg;
    longint                     late_avg;
    bit                         energy_bad;
    bit                         energy_good;
    bit                         watchdog_bad;
    bit                         watchdog_good;
    test_count_t                energy_test;
    test_count_t                watchdog;
    int unsigned                settle_count;
    logic signed [15:0]         slip_avg;
    bit                         slip_flag;
    bit                         armed;
    bit                         clean;
    bit                         reported;
    rec_phase_e                 phase;
    rec_trigger_e               trigger;
    logic signed [33:0]         code_step;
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

  // PCF vectors of one replica pair: a = (k z1 + 256 z2) >>> 9, b = (256 z1 + k z2) >>> 9,
  // c = (z1 + z2) >>> 1, per part
  function automatic cacc_t pcf_vector(input cacc_t z1, input cacc_t z2, input int w1, input int w2,
                                       input int shift);
    cacc_t v;
    v.re = ACC_W'((longint'(z1.re) * w1 + longint'(z2.re) * w2) >>> shift);
    v.im = ACC_W'((longint'(z1.im) * w1 + longint'(z2.im) * w2) >>> shift);
    return v;
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input cacc_t v);
    logic [MAG_W-1:0] mag;
    logic signed [ANGLE_W-1:0] angle;
    cordic(v.re, v.im, mag, angle);
    return mag;
  endfunction

  // R = max(0, |a| + |b| - (((256 + k) |c|) >> 8)) of one replica pair
  function automatic logic [31:0] pcf_combination(input cacc_t z1, input cacc_t z2,
                                                  input logic [7:0] k);
    longint mag_a;
    longint mag_b;
    longint mag_c;
    longint r;
    mag_a = longint'(magnitude(pcf_vector(z1, z2, int'(k), 256, 9)));
    mag_b = longint'(magnitude(pcf_vector(z1, z2, 256, int'(k), 9)));
    mag_c = longint'(magnitude(pcf_vector(z1, z2, 1, 1, 1)));
    r = mag_a + mag_b - (((256 + longint'(k)) * mag_c) >> 8);
    return r < 0 ? 32'd0 : 32'(r);
  endfunction

  // q = max(0, |z1| + |z2| - 2 |c|), the kappa = 0 combination of the energy test
  function automatic longint pcf_energy_term(input cacc_t z1, input cacc_t z2);
    longint q;
    q = longint'(magnitude(z1)) + longint'(magnitude(z2))
        - 2 * longint'(magnitude(pcf_vector(z1, z2, 1, 1, 1)));
    return q < 0 ? 0 : q;
  endfunction

  // nf = (nsamp * power_ref * 114 * NBW) >> 29 without rounding; the product needs 73 bits
  function automatic longint unsigned noise_floor(input logic [NSAMP_W-1:0] nsamp,
                                                  input logic [POWER_W-1:0] power_ref,
                                                  input logic [15:0] nbw);
    logic [127:0] product;
    product = 128'(nsamp) * 128'(power_ref) * 128'(NOISE_GAIN) * 128'(nbw);
    return 64'(product >> NOISE_NBW_SHIFT);
  endfunction

  // Samples from the lock dump to S, modulo 2^41, clamped to 32 bits
  function automatic logic [31:0] lock_time(input logic [SAMPLE_TAG_W-1:0] lock_sample,
                                            input logic [SAMPLE_TAG_W-1:0] sample);
    logic [SAMPLE_TAG_W-1:0] distance;
    distance = sample - lock_sample;
    if (longint'(distance) > LOCK_TIME_MAX) return 32'hFFFF_FFFF;
    return 32'(distance);
  endfunction

  // Fail and pass counts and the clean bit of one test after a dump; a settling test never fails
  function automatic test_count_t count_test(input test_count_t test, input bit bad, input bit good,
                                             input bit settling, input logic [7:0] lock_on);
    if (bad) begin
      if (!settling && test.fail < COUNT_MAX) test.fail++;
      test.pass = 0;
      test.clean = 1'b0;
    end else if (good) begin
      test.fail = 0;
      if (test.pass < COUNT_MAX) test.pass++;
      if (test.pass >= lock_on) test.clean = 1'b1;
    end else begin
      test.pass = 0;
    end
    return test;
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
    bit                   slip;
    logic signed [15:0]   slip_avg;
    bit                   armed;

    // Sine-BOC monitor
    logic [7:0]           kappa;
    longint               energy_avg;
    longint               early_avg;
    longint               late_avg;
    test_count_t          energy_test;
    test_count_t          watchdog;
    int unsigned          settle_count;
    bit                   clean;
    bit                   reported;
    bit                   side_peak;
    int unsigned          clean_run;

    // Epoch sample of the dump that last set reported code lock
    logic [SAMPLE_TAG_W-1:0] lock_sample;

    // Recovery sequencer
    rec_phase_e           phase;
    bit                   wait_armed;
    int unsigned          wait_count;
    int unsigned          offset_index;
    int unsigned          dwell_index;
    logic [71:0]          energy_sum;
    int                   best_index;
    logic [71:0]          best_energy;
    logic signed [33:0]   move_rest;
    bit                   move_ends_recovery;
    int unsigned          failed_sweeps;
    int unsigned          unlocked_recoveries;
    bit                   failed;

    // Recovery events of the session, for messages
    int unsigned          session_triggers[TRIGGER_WATCHDOG + 1];
    int unsigned          session_returns;
    int unsigned          session_failed_sweeps;
    int unsigned          failures_by_relock;
    int unsigned          failures_by_sweeps;

    // Held measurement record
    bit                   held;
    meas_rec_t            held_rec;
    int unsigned          held_left;
    bit                   held_lock;
    bit                   held_side;
    bit                   held_slip;
    bit                   held_seen;
    bit                   held_boc;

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
      slip = 1'b0;
      slip_avg = '0;
      armed = 1'b0;
      kappa = '0;
      lock_sample = '0;
      held = 1'b0;
      held_rec = '0;
      clear_boc();
      clear_counts();
    endfunction

    // Monitor tests and recovery of a new session
    function void clear_boc();
      energy_avg = 0;
      early_avg = 0;
      late_avg = 0;
      clear_tests();
      settle_count = 0;
      clean = 1'b0;
      reported = 1'b0;
      side_peak = 1'b0;
      clean_run = 0;
      phase = REC_TRACK;
      wait_armed = 1'b0;
      wait_count = 0;
      offset_index = 0;
      dwell_index = 0;
      energy_sum = '0;
      best_index = -1;
      best_energy = '0;
      move_rest = '0;
      move_ends_recovery = 1'b0;
      failed_sweeps = 0;
      unlocked_recoveries = 0;
      failed = 1'b0;
    endfunction

    // Counts and clean bits of both tests
    function void clear_tests();
      energy_test = '{fail: 0, pass: 0, clean: 1'b0};
      watchdog = '{fail: 0, pass: 0, clean: 1'b0};
    endfunction

    // Counts of the recovery events of a session, kept past its end for messages
    function void clear_counts();
      foreach (session_triggers[i]) session_triggers[i] = 0;
      session_returns = 0;
      session_failed_sweeps = 0;
      failures_by_relock = 0;
      failures_by_sweeps = 0;
    endfunction
  endclass

  // One object models the loop processor of the whole block:
  //   spt_lp_model lp = new(64);
  //   lp.cfg_write(channel, bank, word, data)  word 0..26 of a bank (23..26 are MON2, REC0, REC1, MON3)
  //   lp.session(channel, tag, running, gen)   session event from the registers
  //   lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec)
  // Calls act in the order they are made, and only the order of one channel's
  // calls matters. A record of a stale session or an idle channel gives no output.
  // A record is judged against the session that stands when process() is called.
  // The block may also drop a record taken less than 400 cycles before a session
  // event; the testbench allows for that.
  // Records released by a session event, and any beyond the first of one
  // process call, wait in `released` in output order.
  // Record loss is left 0, because the stream unit sets it.
  class spt_lp_model;
    int num_channels;
    spt_lp_chan chan[];
    lp_trace_t last;
    meas_rec_t released[$];
    bit vevl_enable;

    // Counts of recovery events, for coverage
    int triggers[TRIGGER_WATCHDOG + 1];
    int sweeps_failed;
    int returns;
    int failures_by_sweeps;
    int failures_by_relock;
    int releases_window;
    int releases_early;
    int releases_before_dump;

    // A new session clears the lock counters, locks, C/N0 and the saturation
    // bit. Clearing either can be switched off to diagnose a mismatch.
    bit session_clears_monitor;
    bit session_clears_saturation;

    function new(int channels = 64);
      num_channels = channels;
      vevl_enable = 1'b1;
      foreach (triggers[i]) triggers[i] = 0;
      sweeps_failed = 0;
      returns = 0;
      failures_by_sweeps = 0;
      failures_by_relock = 0;
      releases_window = 0;
      releases_early = 0;
      releases_before_dump = 0;
      session_clears_monitor = 1'b1;
      session_clears_saturation = 1'b1;
      reset();
    endfunction

    // State after rst_n: every channel idle, session 0, monitor cleared
    function void reset();
      chan = new[num_channels];
      foreach (chan[c]) chan[c] = new();
      released.delete();
    endfunction

    // Configuration word 0..26 of a bank
    function void cfg_write(int channel, bit bank, int word, logic [31:0] data);
      if (channel < 0 || channel >= num_channels || word < 0 || word >= LP_CFG_WORDS) begin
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
      if (ch.held) release_held(ch, 1'b1);
      if (tag != ch.tag || (running && !ch.running)) begin
        ch.first = 1'b1;
        ch.armed = 1'b0;
        ch.clear_boc();
        if (running) ch.clear_counts();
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

    // Code lock as reported: presence alone for BPSK-R, and for sine-BOC with the channel armed,
    // both monitor tests clean and no recovery in progress
    function bit code_lock(int channel);
      return chan[channel].reported;
    endfunction

    function bit presence_lock(int channel);
      return chan[channel].code_lock;
    endfunction

    function bit carrier_lock(int channel);
      return chan[channel].carrier_lock;
    endfunction

    function logic [15:0] cn0(int channel);
      return chan[channel].cn0;
    endfunction

    function logic [7:0] kappa(int channel);
      return chan[channel].kappa;
    endfunction

    function bit in_recovery(int channel);
      return chan[channel].phase != REC_TRACK;
    endfunction

    function bit held_record(int channel);
      return chan[channel].held;
    endfunction

    // Process one record from an engine
    function void process(input dump_rec_t rec,
                          output bit has_upd, output nco_upd_t upd,
                          output bit has_stat, output lp_status_t stat,
                          output bit has_rec, output meas_rec_t mrec);
      int first_new;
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
      first_new = released.size();
      if (rec.kind == REC_DUMP) begin
        process_dump(rec, upd, stat);
        has_upd = 1'b1;
        has_stat = 1'b1;
      end else begin
        complete_marker(rec);
      end

      // The first new record goes out here, later ones stay queued behind it
      if (released.size() > first_new) begin
        has_rec = 1'b1;
        mrec = released[first_new];
        released.delete(first_new);
      end
    endfunction

    // Write out a held record; early release sets the side-peak flag of a sine-BOC record
    function void release_held(spt_lp_chan ch, bit early);
      meas_rec_t mrec;
      mrec = ch.held_rec;
      mrec.flags[FLAG_CODE_LOCK] = ch.held_lock;
      mrec.flags[FLAG_SIDE_PEAK] = ch.held_boc && (ch.held_side || early);
      mrec.flags[FLAG_CYCLE_SLIP] = ch.held_slip;
      released.push_back(mrec);
      ch.held = 1'b0;
      if (early) releases_early++;
      else releases_window++;
      if (early && !ch.held_seen) releases_before_dump++;
    endfunction

    // Measurement record from a marker and the monitor state as it stands
    function void complete_marker(input dump_rec_t rec);
      spt_lp_chan ch = chan[rec.channel];
      lp_bank_t cfg = ch.bank[rec.gen[0]];
      meas_rec_t mrec;
      bit boc;
      logic [7:0] window;
      boc = cfg[LPW_MODE][0];
      window = cfg[LPW_MON1][23:16];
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
      mrec.flags[FLAG_CODE_LOCK] = boc ? ch.reported : ch.code_lock;
      mrec.flags[FLAG_CARRIER_LOCK] = ch.carrier_lock;
      mrec.flags[FLAG_CYCLE_SLIP] = ch.slip;
      mrec.flags[FLAG_SATURATION] = ch.saturation;
      mrec.flags[FLAG_PILOT] = cfg[LPW_MODE][1];
      ch.saturation = 1'b0;
      ch.slip = 1'b0;

      // Lock time at S, which a held record keeps whatever its window finds
      mrec.lock_time = mrec.flags[FLAG_CODE_LOCK] ? lock_time(ch.lock_sample, rec.sample) : 32'd0;
      if (boc) begin
        mrec.flags[FLAG_SIDE_PEAK] = ch.side_peak;
        mrec.flags[FLAG_RECOVERY] = ch.phase != REC_TRACK;
        mrec.flags[15:8] = ch.kappa;
      end

      // Hold the record for the window of dumps behind it
      if (ch.held) release_held(ch, 1'b1);
      if (window == 0) begin
        released.push_back(mrec);
        return;
      end
      ch.held = 1'b1;
      ch.held_rec = mrec;
      ch.held_left = window;
      ch.held_lock = mrec.flags[FLAG_CODE_LOCK];
      ch.held_side = 1'b0;
      ch.held_slip = mrec.flags[FLAG_CYCLE_SLIP];
      ch.held_seen = 1'b0;
      ch.held_boc = boc;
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
      bit boc;
      bit pilot;
      logic [3:0] avg_shift;
      logic [7:0] sig_thr;
      logic [7:0] lock_on;
      logic [7:0] lock_off;
      logic [15:0] pli_thr;
      logic [3:0] slip_shift;
      logic signed [16:0] slip_diff;
      bit slip_flag;
      bit armed_before;
      longint unsigned pw;
      longint unsigned nf;
      logic signed [79:0] lhs;
      logic signed [79:0] rhs;
      bit present;
      bit lock_before;
      bit reported_before;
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
      longint aid_product;
      longint dll_sum;
      logic [31:0] pcf_e;
      logic [31:0] pcf_l;
      longint energy;
      bit energy_trip;
      bit watchdog_trip;
      bit started;
      bit recovering;
      logic signed [33:0] step;

      boc = cfg[LPW_MODE][0];
      pilot = cfg[LPW_MODE][1];
      sig_thr = cfg[LPW_MON0][7:0];
      avg_shift = cfg[LPW_MON0][11:8];
      lock_on = cfg[LPW_MON0][23:16];
      lock_off = cfg[LPW_MON0][31:24];
      pli_thr = cfg[LPW_MON1][15:0];
      slip_shift = cfg[LPW_MON0][15:12];
      if (boc && ch.first) ch.kappa = cfg[LPW_KAPPA][7:0];

      // Magnitudes and angle
      cordic(rec.acc[CORR_E1].re, rec.acc[CORR_E1].im, mag_e, angle_e);
      cordic(rec.acc[CORR_L1].re, rec.acc[CORR_L1].im, mag_l, angle_l);
      cordic(rec.acc[CORR_P].re, rec.acc[CORR_P].im, mag_p, theta);

      // Code discriminator, from the PCF combinations for sine-BOC
      pcf_e = '0;
      pcf_l = '0;
      if (boc) begin
        pcf_e = pcf_combination(rec.acc[CORR_E1], rec.acc[CORR_E2], ch.kappa);
        pcf_l = pcf_combination(rec.acc[CORR_L1], rec.acc[CORR_L2], ch.kappa);
        disc = code_disc(MAG_W'(pcf_e), MAG_W'(pcf_l));
      end else begin
        disc = code_disc(mag_e, mag_l);
      end

      // Carrier discriminators
      pe = pilot ? theta : costas_fold(theta);
      if (ch.first) begin
        fe = 16'sd0;
      end else begin
        theta_diff = theta - ch.theta_prev;
        fe = pilot ? theta_diff : costas_fold(theta_diff);
      end
      ch.theta_prev = theta;

      // Prompt power and noise floor; a recovery reseeds the average at its first dwell dump
      pw = longint'(mag_p) * longint'(mag_p);
      nf = noise_floor(rec.nsamp, rec.power_ref, cfg[LPW_MON3][15:0]);
      if (ch.first) ch.prompt_avg = longint'(nf) + ((longint'(pw) - longint'(nf)) >>> avg_shift);
      else if (boc && ch.phase == REC_DWELL && ch.dwell_index == 0) ch.prompt_avg = longint'(pw);
      else ch.prompt_avg = ch.prompt_avg + ((longint'(pw) - ch.prompt_avg) >>> avg_shift);

      // Signal presence and code lock
      lhs = 80'(ch.prompt_avg) * 16;
      rhs = 80'(sig_thr) * 80'(nf);
      present = lhs > rhs;
      lock_before = ch.code_lock;
      if (present) begin
        ch.code_absent_count = 0;
        if (ch.code_present_count < COUNT_MAX) ch.code_present_count++;
        if (ch.code_present_count >= lock_on) ch.code_lock = 1'b1;
      end else begin
        ch.code_present_count = 0;
        if (ch.code_absent_count < COUNT_MAX) ch.code_absent_count++;
        if (ch.code_absent_count >= lock_off) ch.code_lock = 1'b0;
      end

      // Restart code lock on the dump skipped after the second return step
      if (boc && ch.phase == REC_MOVE_SKIP2) begin
        ch.code_present_count = 0;
        ch.code_absent_count = 0;
        ch.code_lock = 1'b0;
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
        cn0_wide = ((longint'(q) * CN0_SCALE) >>> 8) + longint'($signed(cfg[LPW_MON3][31:16]));
        if (cn0_wide < 0) cn0_wide = 0;
        if (cn0_wide > 65535) cn0_wide = 65535;
        ch.cn0 = 16'(cn0_wide);
      end

      // Saturation since the previous record
      if (rec.sat != '0) ch.saturation = 1'b1;

      // Average the phase error while the channel was armed before the dump, and flag slips on it
      armed_before = ch.armed && !ch.first;
      if (!armed_before) begin
        ch.slip_avg = '0;
      end else begin
        slip_diff = 17'(pe) - 17'(ch.slip_avg);
        ch.slip_avg = ch.slip_avg + 16'(slip_diff >>> slip_shift);
      end
      slip_flag = armed_before
                  && (ch.slip_avg < 0 ? -int'(ch.slip_avg) : int'(ch.slip_avg))
                     >= (int'(cfg[LPW_MON2][31:24]) << 8);
      if (slip_flag) ch.slip = 1'b1;

      // Carrier lock arms the channel, and only a loss of code lock disarms it
      ch.armed = (armed_before || ch.carrier_lock) && ch.code_lock;

      // Sine-BOC monitor tests, reported lock and recovery
      last.trigger = TRIGGER_NONE;
      reported_before = ch.reported;
      energy = 0;
      energy_trip = 1'b0;
      watchdog_trip = 1'b0;
      started = 1'b0;
      step = '0;
      recovering = 1'b0;
      if (boc) begin
        monitor_boc(ch, cfg, rec, nf, energy, energy_trip, watchdog_trip);
        sequence_recovery(ch, cfg, present, lock_before, energy_trip, watchdog_trip, energy,
                          started, recovering, step);

        // Drop clean and reported lock from the start of a recovery until tracking resumes
        if (recovering) begin
          ch.clean = 1'b0;
          ch.reported = 1'b0;
          ch.clean_run = 0;
        end

        // Clear both tests once the dump that starts a recovery has been judged
        if (started) begin
          ch.clear_tests();
          ch.side_peak = 1'b1;
        end
      end else begin
        ch.reported = ch.code_lock;
        last.energy_bad = 1'b0;
        last.energy_good = 1'b0;
        last.watchdog_bad = 1'b0;
        last.watchdog_good = 1'b0;
      end
      if (ch.reported && !reported_before) ch.lock_sample = rec.sample;

      // Loop filters with the set chosen by carrier lock, or the wide set in recovery
      coef_base = (ch.carrier_lock && !recovering) ? LPW_COEF_TRACK : LPW_COEF_WIDE;
      if (ch.first) begin
        ch.w1 = longint'(rec.carrier_rate) <<< 24;
        ch.w2 = 0;
        ch.dll = 0;
      end
      // A recovery holds the carrier states as it holds the DLL
      if (recovering) begin
        crate = 32'(ch.w1 >>> 24);
      end else begin
        ch.w2 = ch.w2 + coef_term(cfg[coef_base + int'(COEF_PLL_K3)], pe)
              + coef_term(cfg[coef_base + int'(COEF_FLL_K2)], fe);
        ch.w1 = ch.w1 + ch.w2 + coef_term(cfg[coef_base + int'(COEF_PLL_K2)], pe)
              + coef_term(cfg[coef_base + int'(COEF_FLL_K1)], fe);
        crate = 32'((ch.w1 + coef_term(cfg[coef_base + int'(COEF_PLL_K1)], pe)) >>> 24);
      end
      aid_product = longint'(crate) * longint'(cfg[LPW_AID][23:0]);
      aid = 32'(aid_product >>> 24);
      if (recovering) begin
        rate = cfg[LPW_CODE_NOMINAL] + aid;
      end else begin
        ch.dll = ch.dll + coef_term(cfg[coef_base + int'(COEF_DLL_K2)], disc);
        dll_sum = ch.dll + coef_term(cfg[coef_base + int'(COEF_DLL_K1)], disc);
        rate = cfg[LPW_CODE_NOMINAL] + aid + 32'(dll_sum >>> 24);
      end

      // Kappa back to pull-in at a recovery start, else ramp on clean lock held RAMP_HOLD dumps
      if (started) begin
        ch.kappa = cfg[LPW_KAPPA][7:0];
      end else if (boc && ch.clean && ch.clean_run >= int'(cfg[LPW_REC1][23:16])) begin
        if (int'(ch.kappa) + int'(cfg[LPW_KAPPA][23:16]) < int'(cfg[LPW_KAPPA][15:8]))
          ch.kappa = ch.kappa + cfg[LPW_KAPPA][23:16];
        else ch.kappa = cfg[LPW_KAPPA][15:8];
      end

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
      last.tracking_set = coef_base == LPW_COEF_TRACK;
      last.w1 = ch.w1;
      last.w2 = ch.w2;
      last.dll = ch.dll;
      last.pcf_early = pcf_e;
      last.pcf_late = pcf_l;
      last.kappa = ch.kappa;
      last.energy = energy;
      last.energy_avg = ch.energy_avg;
      last.early_avg = ch.early_avg;
      last.late_avg = ch.late_avg;
      last.energy_test = ch.energy_test;
      last.watchdog = ch.watchdog;
      last.settle_count = ch.settle_count;
      last.slip_avg = ch.slip_avg;
      last.slip_flag = slip_flag;
      last.armed = ch.armed;
      last.clean = ch.clean;
      last.reported = ch.reported;
      last.phase = ch.phase;
      last.code_step = step;
      ch.first = 1'b0;

      // A held record counts this dump, and goes out after WINDOW of them. Its code-lock
      // flag stays the marker's until the first window dump replaces it.
      if (ch.held) begin
        ch.held_lock = (ch.held_lock || !ch.held_seen) && ch.reported;
        ch.held_side |= boc && ch.side_peak;
        ch.held_slip |= slip_flag;
        ch.held_seen = 1'b1;
        ch.held_left--;
        if (ch.held_left == 0) release_held(ch, 1'b0);
      end

      // NCO update two blocks after the epoch sample
      upd = '0;
      upd.slot = rec.channel[SLOT_W-1:0];
      upd.session = rec.session;
      upd.apply_block = rec.sample[SAMPLE_TAG_W-1:OFFSET_W] + 32'd2;
      upd.code_rate = rate;
      upd.carrier_rate = crate;
      upd.code_step = step;

      // Status to the registers
      stat = '0;
      stat.channel = rec.channel;
      stat.session = rec.session;
      stat.gen = rec.gen;
      stat.code_lock = ch.reported;
      stat.carrier_lock = ch.carrier_lock;
      stat.side_peak = boc && ch.side_peak;
      stat.recovery = ch.phase != REC_TRACK;
      stat.failed = ch.failed;
      stat.cn0 = ch.cn0;
    endfunction

    // Energy test, side-peak watchdog, settling, reported lock and the side-peak flag of one dump
    function void monitor_boc(spt_lp_chan ch, lp_bank_t cfg, dump_rec_t rec,
                              longint unsigned nf, output longint energy,
                              output bit energy_trip, output bit watchdog_trip);
      longint q_early;
      longint q_late;
      longint early_power;
      longint late_power;
      logic [7:0] lock_on;
      logic [7:0] lock_off;
      logic [7:0] wd_limit;
      logic [3:0] avg_shift;
      logic signed [79:0] threshold;
      logic signed [79:0] level;
      bit tracking;
      bit settling;
      bit energy_bad;
      bit energy_good;
      bit watchdog_bad;
      bit watchdog_good;
      int unsigned energy_fail_before;
      int unsigned watchdog_fail_before;
      bit energy_clean;
      bit watchdog_clean;
      bit above_floor;
      lock_on = cfg[LPW_MON0][23:16];
      lock_off = cfg[LPW_MON0][31:24];
      avg_shift = cfg[LPW_MON0][11:8];
      wd_limit = cfg[LPW_MON2][23:16];
      tracking = ch.phase == REC_TRACK;
      energy_bad = 1'b0;
      energy_good = 1'b0;
      watchdog_bad = 1'b0;
      watchdog_good = 1'b0;
      energy_trip = 1'b0;
      watchdog_trip = 1'b0;

      // PCF energy of the dump, which the sweep uses too
      q_early = pcf_energy_term(rec.acc[CORR_E1], rec.acc[CORR_E2]);
      q_late = pcf_energy_term(rec.acc[CORR_L1], rec.acc[CORR_L2]);
      energy = q_early * q_early + q_late * q_late;

      // Seed the averages and start settling at a session's first dump
      if (ch.first) begin
        ch.energy_avg = 0;
        ch.early_avg = vevl_enable ? longint'(nf) : 0;
        ch.late_avg = ch.early_avg;
        ch.clear_tests();
        ch.settle_count = cfg[LPW_MON1][31:24];
      end else if (tracking && ch.settle_count != 0) begin
        ch.settle_count--;
      end
      settling = ch.settle_count != 0;

      // Averages and both tests on tracking dumps only
      if (tracking) begin
        ch.energy_avg = ch.energy_avg + ((energy - ch.energy_avg) >>> avg_shift);
        if (vevl_enable) begin
          early_power = longint'(magnitude(rec.acc[CORR_VE])) * longint'(magnitude(rec.acc[CORR_VE]));
          late_power = longint'(magnitude(rec.acc[CORR_VL])) * longint'(magnitude(rec.acc[CORR_VL]));
          ch.early_avg = ch.early_avg + ((early_power - ch.early_avg) >>> avg_shift);
          ch.late_avg = ch.late_avg + ((late_power - ch.late_avg) >>> avg_shift);
        end

        // Energy: bad below t, good from t + t/4
        threshold = 80'(cfg[LPW_MON2][7:0]) * 80'(ch.prompt_avg);
        level = 80'(ch.energy_avg) * 16;
        energy_bad = level < threshold;
        energy_good = level >= threshold + (threshold >>> 2);

        // Watchdog: bad above t, good up to t - t/4
        threshold = 80'(cfg[LPW_MON2][15:8]) * 80'(ch.prompt_avg);
        level = 80'(ch.early_avg > ch.late_avg ? ch.early_avg : ch.late_avg) * 16;
        watchdog_bad = level > threshold;
        watchdog_good = level <= threshold - (threshold >>> 2);

        energy_fail_before = ch.energy_test.fail;
        watchdog_fail_before = ch.watchdog.fail;
        ch.energy_test = count_test(ch.energy_test, energy_bad, energy_good, settling, lock_on);
        ch.watchdog = count_test(ch.watchdog, watchdog_bad, watchdog_good, settling, lock_on);
        energy_trip = energy_fail_before < int'(lock_off) && ch.energy_test.fail >= int'(lock_off);
        watchdog_trip = watchdog_fail_before < int'(wd_limit) && ch.watchdog.fail >= int'(wd_limit);
      end

      // The dump skipped after the second return step reseeds the averages, clears the tests
      // and starts settling again
      if (ch.phase == REC_MOVE_SKIP2) begin
        ch.energy_avg = 0;
        ch.early_avg = vevl_enable ? ch.prompt_avg : 0;
        ch.late_avg = ch.early_avg;
        ch.clear_tests();
        ch.settle_count = cfg[LPW_MON1][31:24];
      end

      energy_clean = ch.energy_test.clean && ch.settle_count == 0;
      watchdog_clean = ch.watchdog.clean && ch.settle_count == 0;
      // Clean lock with the C/N0 floor, and reported lock while the channel is armed after the dump
      above_floor = ch.cn0 >= {cfg[LPW_REC1][31:24], 8'h00};
      ch.clean = ch.code_lock && energy_clean && watchdog_clean && above_floor;
      ch.reported = ch.clean && ch.armed;
      ch.side_peak = !energy_clean || !watchdog_clean || !above_floor;
      if (ch.clean) begin
        if (ch.clean_run < COUNT_MAX) ch.clean_run++;
      end else begin
        ch.clean_run = 0;
      end
      last.energy_bad = energy_bad;
      last.energy_good = energy_good;
      last.watchdog_bad = watchdog_bad;
      last.watchdog_good = watchdog_good;
    endfunction

    // Recovery triggers and the sweep of one dump; gives the dump's code step
    function void sequence_recovery(spt_lp_chan ch, lp_bank_t cfg, bit present, bit lock_before,
                                    bit energy_trip, bit watchdog_trip, longint energy,
                                    output bit started, output bit recovering,
                                    output logic signed [33:0] step);
      logic [15:0] rec_step;
      int unsigned count;
      int unsigned dwell;
      int unsigned max_fail;
      bit wait_over;
      longint distance;
      rec_step = cfg[LPW_REC0][15:0];
      count = cfg[LPW_REC0][23:16];
      dwell = cfg[LPW_REC0][27:24];
      max_fail = cfg[LPW_REC0][31:28];

      // The specification leaves DWELL = 0 open; it is taken as one dump
      if (dwell == 0) dwell = 1;
      step = '0;
      started = 1'b0;
      recovering = ch.phase != REC_TRACK;
      last.trigger = TRIGGER_NONE;

      case (ch.phase)
        REC_TRACK: begin
          // Wait for the first clean lock after a session start or a recovery
          if (ch.first) begin
            ch.wait_armed = 1'b1;
            ch.wait_count = 0;
          end
          wait_over = 1'b0;
          if (ch.wait_armed) begin
            ch.wait_count++;
            if (ch.clean) ch.wait_armed = 1'b0;
            else if (ch.wait_count >= int'(cfg[LPW_REC1][7:0])) wait_over = 1'b1;
          end

          // Start on a missed lock, a lost lock or a trip
          if (wait_over) last.trigger = TRIGGER_WAIT;
          else if (lock_before && !ch.code_lock && ch.settle_count == 0) last.trigger = TRIGGER_LOST;
          else if (energy_trip) last.trigger = TRIGGER_ENERGY;
          else if (watchdog_trip) last.trigger = TRIGGER_WATCHDOG;
          if (last.trigger != TRIGGER_NONE) begin
            triggers[int'(last.trigger)]++;
            ch.session_triggers[int'(last.trigger)]++;
            ch.phase = REC_STEP_SKIP;
            ch.wait_armed = 1'b0;
            ch.offset_index = 0;
            ch.best_index = -1;
            ch.best_energy = '0;
            step = 34'(REC_FIRST_OFFSET);
            started = 1'b1;
            recovering = 1'b1;
          end else if (ch.clean && ch.clean_run >= int'(cfg[LPW_REC1][15:8])) begin
            ch.unlocked_recoveries = 0;
          end
        end

        REC_STEP_SKIP: begin
          ch.phase = REC_DWELL;
          ch.dwell_index = 0;
          ch.energy_sum = '0;
        end

        REC_DWELL: begin
          ch.energy_sum = ch.energy_sum + 72'(energy);
          ch.dwell_index++;
          if (ch.dwell_index >= dwell) begin
            if (present && (ch.best_index < 0 || ch.energy_sum > ch.best_energy)) begin
              ch.best_index = int'(ch.offset_index);
              ch.best_energy = ch.energy_sum;
            end
            if (ch.offset_index + 1 < count) begin
              ch.offset_index++;
              step = 34'(longint'(rec_step) << 16);
              ch.phase = REC_STEP_SKIP;
            end else if (ch.best_index >= 0) begin
              ch.failed_sweeps = 0;
              returns++;
              ch.session_returns++;
              distance = (longint'(ch.best_index) - longint'(ch.offset_index)) * (longint'(rec_step) << 16);
              step = 34'(distance >>> 1);
              ch.move_rest = 34'(distance - (distance >>> 1));
              ch.move_ends_recovery = 1'b1;
              ch.phase = REC_MOVE_SKIP1;
            end else begin
              ch.failed_sweeps++;
              sweeps_failed++;
              ch.session_failed_sweeps++;
              if (ch.failed_sweeps >= max_fail) begin
                ch.failed = 1'b1;
                failures_by_sweeps++;
                ch.failures_by_sweeps++;
              end else begin
                // Back to the first offset for the next sweep, in two updates like the return
                distance = -longint'(ch.offset_index) * (longint'(rec_step) << 16);
                step = 34'(distance >>> 1);
                ch.move_rest = 34'(distance - (distance >>> 1));
                ch.move_ends_recovery = 1'b0;
                ch.offset_index = 0;
                ch.best_index = -1;
                ch.best_energy = '0;
                ch.phase = REC_MOVE_SKIP1;
              end
            end
          end
        end

        REC_MOVE_SKIP1: begin
          step = ch.move_rest;
          ch.phase = REC_MOVE_SKIP2;
        end

        default: begin
          if (ch.move_ends_recovery) begin
            ch.phase = REC_TRACK;
            ch.wait_armed = 1'b1;
            ch.wait_count = 0;
            ch.unlocked_recoveries++;
            if (ch.unlocked_recoveries >= max_fail) begin
              ch.failed = 1'b1;
              failures_by_relock++;
              ch.failures_by_relock++;
            end
          end else begin
            ch.phase = REC_DWELL;
            ch.dwell_index = 0;
            ch.energy_sum = '0;
          end
        end
      endcase
    endfunction

    // Recoveries started in a channel's session
    function int recoveries(int channel);
      int n;
      n = 0;
      foreach (chan[channel].session_triggers[i]) n += chan[channel].session_triggers[i];
      return n;
    endfunction

    // Recoveries of a channel's session by trigger, returns and failed sweeps
    function string recovery_string(int channel);
      spt_lp_chan ch = chan[channel];
      return $sformatf("recoveries: wait %0d, lock lost %0d, energy %0d, watchdog %0d; returns %0d, failed sweeps %0d%s",
                       ch.session_triggers[TRIGGER_WAIT], ch.session_triggers[TRIGGER_LOST],
                       ch.session_triggers[TRIGGER_ENERGY], ch.session_triggers[TRIGGER_WATCHDOG],
                       ch.session_returns, ch.session_failed_sweeps,
                       ch.failures_by_relock != 0 ? "; idled by recoveries without lock"
                       : ch.failures_by_sweeps != 0 ? "; idled by failed sweeps" : "");
    endfunction

    function string trace_string();
      return $sformatf({"E=%0d L=%0d P=%0d theta=%0d D=%0d pe=%0d fe=%0d nf=%0d pp=%0d ",
                        "pli=%0d present=%0b first=%0b track=%0b w1=%0d w2=%0d dll=%0d ",
                        "RE=%0d RL=%0d k=%0d energy=%0d pa=%0d ve=%0d vl=%0d ",
                        "energy bad/good/fail/pass/clean=%0b%0b/%0d/%0d/%0b ",
                        "watchdog bad/good/fail/pass/clean=%0b%0b/%0d/%0d/%0b settle=%0d ",
                        "sa=%0d slip=%0b armed=%0b clean=%0b reported=%0b phase=%s step=%0d"},
                       last.mag_early, last.mag_late, last.mag_prompt, last.theta,
                       last.disc_code, last.phase_err, last.freq_err, last.noise_floor,
                       last.prompt_avg, last.pli, last.present, last.first,
                       last.tracking_set, last.w1, last.w2, last.dll, last.pcf_early,
                       last.pcf_late, last.kappa, last.energy, last.energy_avg, last.early_avg,
                       last.late_avg, last.energy_bad, last.energy_good, last.energy_test.fail,
                       last.energy_test.pass, last.energy_test.clean, last.watchdog_bad,
                       last.watchdog_good, last.watchdog.fail, last.watchdog.pass,
                       last.watchdog.clean, last.settle_count, last.slip_avg, last.slip_flag,
                       last.armed, last.clean, last.reported, last.phase.name(), last.code_step);
    endfunction
  endclass

endpackage
