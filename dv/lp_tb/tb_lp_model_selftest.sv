// Loop processor model self-test

module tb_lp_model_selftest;
  import spt_pkg::*;
  import spt_lp_model_pkg::*;

  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      $display("MISMATCH %s: got %0d, want %0d", what, got, want);
      errors++;
    end
  endtask

  // CORDIC against the spec's arithmetic worked by hand
  task automatic check_cordic(input int a, input int b, input int want_mag, input int want_angle);
    logic [MAG_W-1:0] mag;
    logic signed [ANGLE_W-1:0] angle;
    cordic(ACC_W'(a), ACC_W'(b), mag, angle);
    check($sformatf("cordic(%0d, %0d) magnitude", a, b), longint'(mag), want_mag);
    check($sformatf("cordic(%0d, %0d) angle", a, b), longint'(angle), want_angle);
  endtask

  function automatic real abs_real(input real x);
    return x < 0.0 ? -x : x;
  endfunction

  // CORDIC against double precision, within the iteration and truncation error
  task automatic check_cordic_real(input int trials);
    real gain;
    real true_mag;
    real true_angle;
    real angle_err;
    real worst_mag;
    real worst_angle;
    logic [MAG_W-1:0] mag;
    logic signed [ANGLE_W-1:0] angle;
    int a;
    int b;
    gain = 1.0;
    for (int i = 0; i < CORDIC_ITER; i++) gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    worst_mag = 0.0;
    worst_angle = 0.0;
    for (int t = 0; t < trials; t++) begin
      // Draw magnitudes over the whole range, edges included
      case (t % 4)
        0: begin a = $signed($urandom) >>> 4; b = $signed($urandom) >>> 4; end
        1: begin a = $signed($urandom) >>> (4 + $urandom_range(0, 24)); b = $signed($urandom) >>> (4 + $urandom_range(0, 24)); end
        2: begin a = -(1 << 27); b = ($urandom_range(0, 1) != 0) ? -(1 << 27) : (1 << 27) - 1; end
        default: begin a = $signed($urandom) >>> 20; b = $signed($urandom) >>> 20; end
      endcase
      cordic(ACC_W'(a), ACC_W'(b), mag, angle);
      true_mag = gain * $sqrt(real'(a) * real'(a) + real'(b) * real'(b));
      if (abs_real(real'(mag) - true_mag) > 6.0 + 1.0e-5 * true_mag) begin
        $display("MISMATCH cordic(%0d, %0d) magnitude %0d, double precision %f", a, b, mag, true_mag);
        errors++;
      end
      if (abs_real(real'(mag) - true_mag) > worst_mag) worst_mag = abs_real(real'(mag) - true_mag);
      if (true_mag > 100000.0) begin
        true_angle = $atan2(real'(b), real'(a)) / (2.0 * 3.14159265358979) * 65536.0;
        angle_err = real'(angle) - true_angle;
        if (angle_err > 32768.0) angle_err -= 65536.0;
        if (angle_err < -32768.0) angle_err += 65536.0;
        if (abs_real(angle_err) > 8.0) begin
          $display("MISMATCH cordic(%0d, %0d) angle %0d, double precision %f", a, b, angle, true_angle);
          errors++;
        end
        if (abs_real(angle_err) > worst_angle) worst_angle = abs_real(angle_err);
      end
      checks++;
    end
    $display("cordic against double precision: %0d vectors, worst magnitude error %.2f, worst angle error %.2f",
             trials, worst_mag, worst_angle);
  endtask

  // Configuration of the filter-step channel
  task automatic write_bank(spt_lp_model lp, int channel, bit bank, logic [31:0] mon1);
    logic [31:0] track [NUM_COEF];
    logic [31:0] wide [NUM_COEF];
    track = '{(5 << 16) | 30000, (1 << 16) | 700, (8 << 16) | 40000, (3 << 16) | 5000, 20,
              (6 << 16) | 1000, (2 << 16) | 300};
    wide = '{(6 << 16) | 30000, (2 << 16) | 700, (9 << 16) | 40000, (4 << 16) | 5000,
             (1 << 16) | 20, (7 << 16) | 1000, (3 << 16) | 300};
    for (int w = 0; w < LP_CFG_WORDS; w++) lp.cfg_write(channel, bank, w, 32'h0);
    lp.cfg_write(channel, bank, CFG_WORDS + MON_MON2 / 4, 32'hFF00_0000);
    lp.cfg_write(channel, bank, LPW_MON3, 32'd4096);
    lp.cfg_write(channel, bank, CH_CODE_NOMINAL / 4, 114432000);
    lp.cfg_write(channel, bank, CH_AID / 4, 10894);
    lp.cfg_write(channel, bank, CH_MON0 / 4, (2 << 24) | (2 << 16) | (2 << 8) | 32);
    lp.cfg_write(channel, bank, CH_MON1 / 4, mon1);
    for (int k = 0; k < NUM_COEF; k++) begin
      lp.cfg_write(channel, bank, CH_COEF_TRACK / 4 + k, track[k]);
      lp.cfg_write(channel, bank, CH_COEF_WIDE / 4 + k, wide[k]);
    end
  endtask

  function automatic dump_rec_t make_dump(int channel, logic [7:0] session, logic [3:0] gen,
                                          int e_re, int e_im, int l_re, int l_im,
                                          int p_re, int p_im, int nsamp, int power_ref,
                                          int carrier_rate);
    dump_rec_t rec;
    rec = '0;
    rec.kind = REC_DUMP;
    rec.channel = CHANNEL_W'(channel);
    rec.session = session;
    rec.gen = gen;
    rec.sample = {32'd100, 9'd17};
    rec.code_rate = 114432000;
    rec.carrier_rate = carrier_rate;
    rec.acc[CORR_E1] = '{re: ACC_W'(e_re), im: ACC_W'(e_im)};
    rec.acc[CORR_L1] = '{re: ACC_W'(l_re), im: ACC_W'(l_im)};
    rec.acc[CORR_P] = '{re: ACC_W'(p_re), im: ACC_W'(p_im)};
    rec.nsamp = NSAMP_W'(nsamp);
    rec.power_ref = POWER_W'(power_ref);
    return rec;
  endfunction

  task automatic check_step(spt_lp_model lp, dump_rec_t rec, int step, int want_crate,
                            int want_rate, int want_cn0, bit want_code, bit want_carrier,
                            longint want_w1, longint want_dll);
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    $display("filter step %0d: %s", step, lp.trace_string());
    check($sformatf("step %0d has update", step), has_upd, 1);
    check($sformatf("step %0d has status", step), has_stat, 1);
    check($sformatf("step %0d has no record", step), has_rec, 0);
    check($sformatf("step %0d carrier rate", step), upd.carrier_rate, want_crate);
    check($sformatf("step %0d code rate", step), longint'(upd.code_rate), longint'(32'(want_rate)));
    check($sformatf("step %0d apply block", step), upd.apply_block, 102);
    check($sformatf("step %0d slot", step), upd.slot, rec.channel % 8);
    check($sformatf("step %0d code step", step), upd.code_step, 0);
    check($sformatf("step %0d C/N0", step), stat.cn0, want_cn0);
    check($sformatf("step %0d code lock", step), stat.code_lock, want_code);
    check($sformatf("step %0d carrier lock", step), stat.carrier_lock, want_carrier);
    check($sformatf("step %0d w1", step), lp.last.w1, want_w1);
    check($sformatf("step %0d dll", step), lp.last.dll, want_dll);
  endtask

  // Check the PCF vectors, the combination and the energy term worked by hand
  task automatic check_boc_arithmetic();
    cacc_t z1;
    cacc_t z2;
    cacc_t v;
    longint mag;
    longint r;
    $display("lp_model_selftest: PCF arithmetic");
    z1 = '{re: 1000, im: -600};
    z2 = '{re: -700, im: 300};
    v = pcf_vector(z1, z2, 64, 256, 9);
    check("a.re = (64 * 1000 - 256 * 700) >>> 9", v.re, -225);
    check("a.im = (-64 * 600 + 256 * 300) >>> 9", v.im, 75);
    v = pcf_vector(z1, z2, 256, 64, 9);
    check("b.re = (256 * 1000 - 64 * 700) >>> 9", v.re, 412);
    check("b.im = (-256 * 600 + 64 * 300) >>> 9", v.im, -263);
    v = pcf_vector(z1, z2, 1, 1, 1);
    check("c.re", v.re, 150);
    check("c.im", v.im, -150);

    // Gates of opposite sign: |a| + |b| with c = 0; one gate alone gives no PCF
    z1 = '{re: 2000, im: 0};
    z2 = '{re: -2000, im: 0};
    mag = longint'(magnitude('{re: 1000, im: 0}));
    check("R of opposite gates, kappa 0", pcf_combination(z1, z2, 8'd0), 2 * mag);
    check("q of opposite gates", pcf_energy_term(z1, z2), 2 * longint'(magnitude(z1)));
    z2 = '{re: 0, im: 0};
    check("R of one gate", pcf_combination(z1, z2, 8'd0), 0);
    r = longint'(magnitude('{re: 500, im: 0})) + mag - ((384 * mag) >> 8);
    check("R of one gate, kappa 128", pcf_combination(z1, z2, 8'd128), r < 0 ? 0 : r);
    check("q of one gate", pcf_energy_term(z1, z2), 0);
  endtask

  // Check the sweep of a channel without signal: steps, skips, restart and failure
  task automatic check_recovery_steps();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    longint want_steps[15];
    bit want_recovery[15];
    $display("lp_model_selftest: recovery sweep");
    lp = new(64);
    write_bank(lp, 5, 1'b0, 20000);
    lp.cfg_write(5, 1'b0, CH_MODE / 4, 32'h21);
    lp.cfg_write(5, 1'b0, CFG_WORDS + MON_REC0 / 4, {4'd2, 4'd1, 8'd3, 16'h8000});
    lp.cfg_write(5, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'd0, 8'd10, 8'd10, 8'd2});
    lp.session(5, 8'd1, 1'b1, 4'd0);

    // Wait 2, step -1.5, skip, dwell, +0.5, skip, dwell, +0.5, skip, dwell (fail),
    // -0.5, -0.5 back to the first offset, dwell, +0.5, skip, dwell, +0.5, skip, dwell (fail)
    want_steps = '{0, -64'sd6442450944, 0, 64'sd2147483648, 0, 64'sd2147483648, 0,
                   -64'sd2147483648, -64'sd2147483648, 0, 64'sd2147483648, 0, 64'sd2147483648,
                   0, 0};
    want_recovery = '{0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
    for (int k = 0; k < 15; k++) begin
      lp.process(make_dump(5, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 60 * 512 * 256, 0),
                 has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("sweep dump %0d code step", k + 1), upd.code_step, want_steps[k]);
      check($sformatf("sweep dump %0d recovery", k + 1), stat.recovery, want_recovery[k]);
      check($sformatf("sweep dump %0d failed", k + 1), stat.failed, k == 14);
    end
  endtask

  // Check the lock time of records: set, wrap of the sample tag, clamp, loss, relock, new session
  task automatic check_lock_time();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t present;
    dump_rec_t absent;
    dump_rec_t marker;
    logic [SAMPLE_TAG_W-1:0] lock_at;
    $display("lp_model_selftest: lock time");
    lp = new(64);
    write_bank(lp, 30, 1'b0, 20000);
    lp.cfg_write(30, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.cfg_write(30, 1'b0, CH_MODE / 4, 2);
    lp.session(30, 8'd7, 1'b1, 4'd0);
    present = make_dump(30, 7, 0, 0, 0, 0, 0, 1 << 20, 0, 2048, 60 * 512 * 256, 0);
    absent = make_dump(30, 7, 0, 0, 0, 0, 0, 0, 0, 2048, 60 * 512 * 256, 0);
    marker = '0;
    marker.kind = REC_MARKER;
    marker.channel = 30;
    marker.session = 7;

    // Lock set by a dump just below the wrap of the sample tag
    lock_at = '1 - SAMPLE_TAG_W'(99);
    present.sample = lock_at;
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock set", stat.code_lock, 1);
    marker.sample = lock_at;
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time at the lock dump", mrec.lock_time, 0);
    check("lock flag at the lock dump", mrec.flags[FLAG_CODE_LOCK], 1);
    marker.sample = lock_at + SAMPLE_TAG_W'(150);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time across the tag wrap", mrec.lock_time, 150);

    // A later dump in lock keeps the lock sample
    present.sample = SAMPLE_TAG_W'(60);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    marker.sample = lock_at + SAMPLE_TAG_W'(64'hFFFF_FFFE);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time 2^32 - 2", mrec.lock_time, 64'hFFFF_FFFE);
    marker.sample = lock_at + SAMPLE_TAG_W'(64'hFFFF_FFFF);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time 2^32 - 1", mrec.lock_time, 64'hFFFF_FFFF);
    marker.sample = lock_at + SAMPLE_TAG_W'(64'h1_0000_0005);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time clamped past 2^32", mrec.lock_time, 64'hFFFF_FFFF);
    marker.sample = lock_at + SAMPLE_TAG_W'(64'h100_0000_0000);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time clamped at 2^40", mrec.lock_time, 64'hFFFF_FFFF);

    // Lost, then set again by a later dump
    absent.sample = SAMPLE_TAG_W'(4000);
    lp.process(absent, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock lost", stat.code_lock, 0);
    marker.sample = SAMPLE_TAG_W'(4100);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time without lock", mrec.lock_time, 0);
    present.sample = SAMPLE_TAG_W'(9000);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    present.sample = SAMPLE_TAG_W'(11000);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    marker.sample = SAMPLE_TAG_W'(11500);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time after relock", mrec.lock_time, 2500);

    // A new session starts from no lock
    lp.session(30, 8'd8, 1'b1, 4'd0);
    marker.session = 8;
    marker.sample = SAMPLE_TAG_W'(11600);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("new session record", has_rec, 1);
    check("lock time of a new session", mrec.lock_time, 0);
    present.session = 8;
    present.sample = SAMPLE_TAG_W'(13000);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    marker.sample = SAMPLE_TAG_W'(13001);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("lock time in the new session", mrec.lock_time, 1);
  endtask

  // Check the noise floor with the noise-bandwidth factor against products worked in integers
  task automatic check_noise_floor();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    $display("lp_model_selftest: noise floor");
    check("nf, NBW 4096 equals the old floor", noise_floor(38400, 60 * 512 * 256, 4096), 262656000);
    check("nf, NBW 6000", noise_floor(38400, 60 * 512 * 256, 6000), 384750000);
    check("nf, NBW 1, truncated", noise_floor(12345, 33554431, 1), 87958);
    check("nf, every factor at full scale (73-bit product)",
          noise_floor(24'hFF_FFFF, 26'h3FF_FFFF, 16'hFFFF), 64'd15667800453137);
    check("nf, NBW 0", noise_floor(38400, 60 * 512 * 256, 0), 0);

    // Through a dump: MON3 bits 31:16 are not part of NBW
    lp = new(64);
    write_bank(lp, 3, 1'b0, 20000);
    lp.cfg_write(3, 1'b0, LPW_MON3, 32'hBEEF_1770);
    lp.session(3, 8'd1, 1'b1, 4'd0);
    lp.process(make_dump(3, 1, 0, 0, 0, 0, 0, 1000, 0, 38400, 60 * 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("nf of a dump with MON3 0xBEEF1770", lp.last.noise_floor, 384750000);
  endtask

  // Sine-BOC dump with P = (0, 1000), so pp = 1647^2 with AVG_SHIFT 0. E gates of opposite sign
  // give q_E = 2 * 1648 and 16 pa = 64 * 1648^2; VE of (1000, 0) is above P, (0, 1000) equal to it.
  typedef enum int {DUMP_GOOD, DUMP_SIDE, DUMP_EQUAL, DUMP_NO_ENERGY} boc_dump_e;

  function automatic dump_rec_t boc_dump(int channel, logic [7:0] session, boc_dump_e kind);
    dump_rec_t rec;
    rec = make_dump(channel, session, 0, 0, 0, 0, 0, 0, 1000, 2048, 512 * 256, 0);
    if (kind != DUMP_NO_ENERGY) begin
      rec.acc[CORR_E1] = '{re: ACC_W'(1000), im: ACC_W'(0)};
      rec.acc[CORR_E2] = '{re: ACC_W'(-1000), im: ACC_W'(0)};
    end
    if (kind == DUMP_SIDE) rec.acc[CORR_VE] = '{re: ACC_W'(1000), im: ACC_W'(0)};
    if (kind == DUMP_EQUAL) rec.acc[CORR_VL] = '{re: ACC_W'(0), im: ACC_W'(1000)};
    return rec;
  endfunction

  // Monitor window of a sine-BOC test channel: pilot M = 2, AVG_SHIFT 0, SIG_THR 1.0, sweep of 3
  // offsets a half chip apart with one dwell dump
  task automatic boc_channel(spt_lp_model lp, int channel, int lock_on, int lock_off, int settle,
                             int window, int energy_thr, int wd_thr, int wd_limit);
    write_bank(lp, channel, 1'b0, 20000 | (window << 16) | (settle << 24));
    lp.cfg_write(channel, 1'b0, CH_MODE / 4, 32'h23);
    lp.cfg_write(channel, 1'b0, CH_MON0 / 4, (lock_off << 24) | (lock_on << 16) | 16);
    lp.cfg_write(channel, 1'b0, CFG_WORDS + MON_MON2 / 4,
                 {8'd255, 8'(wd_limit), 8'(wd_thr), 8'(energy_thr)});
    lp.cfg_write(channel, 1'b0, CFG_WORDS + MON_REC0 / 4, {4'd4, 4'd1, 8'd3, 16'h8000});
    lp.cfg_write(channel, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'd0, 8'd10, 8'd10, 8'd200});
  endtask

  // Check the bad and good edges of both tests on one dump of a fresh session
  task automatic check_test_edges();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t rec;
    int energy_thr [6];
    bit energy_want [6][2];
    int wd_thr [5];
    bit wd_want [5][2];
    $display("lp_model_selftest: test edges");

    // P = (1000, 0) and VE = P: 16 pa = 64 pp and 16 s = 16 pp, with pp a multiple of 4
    energy_thr = '{0, 51, 52, 64, 65, 255};
    energy_want = '{'{0, 1}, '{0, 1}, '{0, 0}, '{0, 0}, '{1, 0}, '{1, 0}};
    wd_thr = '{0, 15, 16, 21, 22};
    wd_want = '{'{1, 0}, '{1, 0}, '{0, 0}, '{0, 0}, '{0, 1}};
    lp = new(64);
    foreach (energy_thr[i]) begin
      boc_channel(lp, 1, 1, 1, 0, 0, energy_thr[i], 255, 255);
      lp.session(1, 8'(i + 1), 1'b1, 4'd0);
      rec = make_dump(1, 8'(i + 1), 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0);
      rec.acc[CORR_E1] = '{re: ACC_W'(1000), im: ACC_W'(0)};
      rec.acc[CORR_E2] = '{re: ACC_W'(-1000), im: ACC_W'(0)};
      lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("ENERGY_THR %0d bad", energy_thr[i]), lp.last.energy_bad, energy_want[i][0]);
      check($sformatf("ENERGY_THR %0d good", energy_thr[i]), lp.last.energy_good, energy_want[i][1]);
    end
    foreach (wd_thr[i]) begin
      boc_channel(lp, 2, 1, 1, 0, 0, 0, wd_thr[i], 255);
      lp.session(2, 8'(i + 1), 1'b1, 4'd0);
      rec = make_dump(2, 8'(i + 1), 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0);
      rec.acc[CORR_VE] = '{re: ACC_W'(1000), im: ACC_W'(0)};
      lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("WD_THR %0d bad", wd_thr[i]), lp.last.watchdog_bad, wd_want[i][0]);
      check($sformatf("WD_THR %0d good", wd_thr[i]), lp.last.watchdog_good, wd_want[i][1]);
    end

    // ENERGY_THR 0 passes a dump without energy, and WD_THR 0 a dump without VE and VL
    boc_channel(lp, 3, 1, 1, 0, 0, 0, 0, 255);
    lp.session(3, 8'd1, 1'b1, 4'd0);
    lp.process(make_dump(3, 1, 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("open energy test good without energy", lp.last.energy_good, 1);
    check("WD_THR 0 good without VE and VL", lp.last.watchdog_good, 1);
    check("one good dump with LOCK_ON 1 reports lock", stat.code_lock, 1);

    // Without VE and VL the averages stay 0 and the watchdog is good at any ratio
    lp.vevl_enable = 1'b0;
    boc_channel(lp, 4, 1, 1, 0, 0, 0, 0, 1);
    lp.session(4, 8'd1, 1'b1, 4'd0);
    rec = make_dump(4, 1, 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0);
    rec.acc[CORR_VE] = '{re: ACC_W'(1 << 20), im: ACC_W'(0)};
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("no VE and VL: ve stays 0", lp.last.early_avg, 0);
    check("no VE and VL: watchdog good", lp.last.watchdog_good, 1);
    check("no VE and VL: no side-peak flag", stat.side_peak, 0);
  endtask

  // Check the averages against values worked by hand, AVG_SHIFT 2 and nf = 233472
  task automatic check_averages();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    $display("lp_model_selftest: averages");
    lp = new(64);
    boc_channel(lp, 5, 4, 8, 0, 0, 3, 16, 8);
    lp.cfg_write(5, 1'b0, CH_MON0 / 4, (8 << 24) | (4 << 16) | (2 << 8) | 16);
    lp.session(5, 8'd1, 1'b1, 4'd0);

    // First dump: pa from 0, ve and vl from nf
    lp.process(boc_dump(5, 1, DUMP_SIDE), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("first dump nf", lp.last.noise_floor, 233472);
    check("first dump pp = nf + ((1647^2 - nf) >>> 2)", lp.last.prompt_avg, 853256);
    check("first dump pa = (4 * 1648^2) >>> 2", lp.last.energy_avg, 2715904);
    check("first dump ve = nf + ((1648^2 - nf) >>> 2)", lp.last.early_avg, 854080);
    check("first dump vl = nf + ((0 - nf) >>> 2)", lp.last.late_avg, 175104);
    check("first dump watchdog bad", lp.last.watchdog_bad, 1);

    // Second dump without energy, VE or VL
    lp.process(boc_dump(5, 1, DUMP_NO_ENERGY), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("second dump pp", lp.last.prompt_avg, 1318094);
    check("second dump pa", lp.last.energy_avg, 2036928);
    check("second dump ve", lp.last.early_avg, 640560);
    check("second dump vl", lp.last.late_avg, 131328);
    check("first dump bad, second good (640560 <= 0.75 * 1318094)", lp.last.watchdog_good, 1);
    check("second dump watchdog fail count", lp.last.watchdog.fail, 0);
    check("second dump watchdog pass count", lp.last.watchdog.pass, 1);
  endtask

  // Check the counts, hysteresis and settling of both tests, a watchdog trip, the recovery that
  // holds the tests, and the restart of settling after the return
  task automatic check_test_counts();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    boc_dump_e kinds [14];
    int want_fail [14];
    int want_pass [14];
    bit want_reported [14];
    bit want_side [14];
    longint held_avg;
    int recovery_dumps;
    $display("lp_model_selftest: test counts and settling");
    lp = new(64);

    // LOCK_ON 3, LOCK_OFF 4, SETTLE 4, ENERGY_THR 51, WD_THR 16, WD_LIMIT 3
    boc_channel(lp, 6, 3, 4, 4, 0, 51, 16, 3);
    lp.session(6, 8'd1, 1'b1, 4'd0);

    // Dumps 1 to 4 settle: the bad dump 2 leaves the fail count at 0, and the watchdog is clean
    // on dump 5, the first after settling. Dump 6 is in the band and keeps it clean, dump 7 is
    // bad, dump 8 in the band keeps the fail count, dump 9 clears it, and three bad dumps from
    // dump 12 trip the watchdog.
    kinds = '{DUMP_GOOD, DUMP_SIDE, DUMP_GOOD, DUMP_GOOD, DUMP_GOOD, DUMP_EQUAL, DUMP_SIDE,
              DUMP_EQUAL, DUMP_GOOD, DUMP_GOOD, DUMP_GOOD, DUMP_SIDE, DUMP_SIDE, DUMP_SIDE};
    want_fail = '{0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 1, 2, 0};
    want_pass = '{1, 0, 1, 2, 3, 0, 0, 0, 1, 2, 3, 0, 0, 0};
    want_reported = '{0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 1, 0, 0, 0};
    want_side = '{1, 1, 1, 1, 0, 0, 1, 1, 1, 1, 0, 1, 1, 1};
    foreach (kinds[k]) begin
      lp.process(boc_dump(6, 1, kinds[k]), has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("count dump %0d settle count", k + 1), lp.last.settle_count,
            k < 4 ? 4 - k : 0);
      check($sformatf("count dump %0d watchdog fail", k + 1), lp.last.watchdog.fail, want_fail[k]);
      check($sformatf("count dump %0d watchdog pass", k + 1), lp.last.watchdog.pass, want_pass[k]);
      check($sformatf("count dump %0d code lock", k + 1), stat.code_lock, want_reported[k]);
      check($sformatf("count dump %0d side peak", k + 1), stat.side_peak, want_side[k]);
      check($sformatf("count dump %0d recovery", k + 1), stat.recovery, k == 13);
      if (k < 13) check($sformatf("count dump %0d energy good", k + 1), lp.last.energy_good, 1);
    end
    check("third bad dump trips the watchdog", lp.last.trigger, TRIGGER_WATCHDOG);
    check("trip steps to the first offset", upd.code_step, -64'sd6442450944);
    check("trip clears the energy test", lp.last.energy_test.pass, 0);
    held_avg = lp.last.energy_avg;

    // Seven dumps of the sweep hold the averages, and the dump skipped after the second return
    // step reseeds them and starts settling
    recovery_dumps = 0;
    while (lp.in_recovery(6) && recovery_dumps < 20) begin
      lp.process(boc_dump(6, 1, DUMP_NO_ENERGY), has_upd, upd, has_stat, stat, has_rec, mrec);
      recovery_dumps++;
      check($sformatf("recovery dump %0d side peak", recovery_dumps), stat.side_peak, 1);
      check($sformatf("recovery dump %0d no code lock", recovery_dumps), stat.code_lock, 0);
      if (lp.in_recovery(6)) begin
        check($sformatf("recovery dump %0d pa held", recovery_dumps), lp.last.energy_avg, held_avg);
        check($sformatf("recovery dump %0d energy not judged", recovery_dumps),
              lp.last.energy_bad, 0);
      end
    end
    check("dumps from the trip to the end of the return", recovery_dumps, 8);
    check("return dump pa reseeded to 0", lp.last.energy_avg, 0);
    check("return dump ve reseeded to pp", lp.last.early_avg, lp.last.prompt_avg);
    check("return dump vl reseeded to pp", lp.last.late_avg, lp.last.prompt_avg);
    check("return dump settle count", lp.last.settle_count, 4);
    check("return dump watchdog fail", lp.last.watchdog.fail, 0);

    // Four settling dumps after the return. Presence lock is back on the third, carrier lock
    // needs LOCK_ON phase-good dumps from there, and lock is reported on the fifth.
    for (int k = 1; k <= 6; k++) begin
      lp.process(boc_dump(6, 1, DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("after return dump %0d settle count", k), lp.last.settle_count,
            k < 4 ? 4 - k : 0);
      check($sformatf("after return dump %0d carrier lock", k), stat.carrier_lock, k >= 5);
      check($sformatf("after return dump %0d code lock", k), stat.code_lock, k >= 5);
      check($sformatf("after return dump %0d presence lock", k), lp.presence_lock(6), k >= 3);
      check($sformatf("after return dump %0d side peak", k), stat.side_peak, k < 4);
    end

    // Energy test: LOCK_OFF bad dumps trip it, with SETTLE 0
    boc_channel(lp, 7, 1, 4, 0, 0, 51, 16, 3);
    lp.session(7, 8'd1, 1'b1, 4'd0);
    lp.process(boc_dump(7, 1, DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("SETTLE 0: first dump reports lock", stat.code_lock, 1);
    for (int k = 1; k <= 4; k++) begin
      lp.process(boc_dump(7, 1, DUMP_NO_ENERGY), has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("energy bad dump %0d fail count", k), lp.last.energy_test.fail,
            k < 4 ? k : 0);
      check($sformatf("energy bad dump %0d side peak", k), stat.side_peak, 1);
      check($sformatf("energy bad dump %0d recovery", k), stat.recovery, k == 4);
    end
    check("fourth bad dump trips the energy test", lp.last.trigger, TRIGGER_ENERGY);
  endtask

  // Check that sine-BOC lock is reported only while the channel is armed, and that WAIT and the
  // kappa ramp act on clean lock. P = (0, 1000) gives pe 16388 and pli 4195328 on the first
  // dump, which PLI_THR 16500 (4224000) passes and 16000 (4096000) does not. Both tests are
  // clean at once (LOCK_ON 1, SETTLE 0), so lock is clean from the first dump either way. With
  // RAMP_HOLD 2 and STEP 8, kappa ramps after the second dump and every dump after it, and WAIT 3
  // starts no recovery although the channel that is never armed never reports lock.
  task automatic check_carrier_condition();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    int pli_thr [2];
    $display("lp_model_selftest: reported lock needs the channel armed");
    lp = new(64);
    pli_thr = '{16500, 16000};
    foreach (pli_thr[i]) begin
      boc_channel(lp, 16, 1, 1, 0, 0, 51, 16, 3);
      lp.cfg_write(16, 1'b0, CH_MON1 / 4, pli_thr[i]);
      lp.cfg_write(16, 1'b0, CH_KAPPA / 4, {8'd0, 8'd8, 8'd77, 8'd0});
      lp.cfg_write(16, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'd0, 8'd2, 8'd10, 8'd3});
      lp.session(16, 8'(i + 1), 1'b1, 4'd0);
      for (int k = 1; k <= 4; k++) begin
        lp.process(boc_dump(16, 8'(i + 1), DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
        if (k == 1) begin
          check($sformatf("PLI_THR %0d: pli", pli_thr[i]), lp.last.pli, 4195328);
          check($sformatf("PLI_THR %0d: presence lock", pli_thr[i]), lp.presence_lock(16), 1);
          check($sformatf("PLI_THR %0d: energy clean", pli_thr[i]), lp.last.energy_test.clean, 1);
          check($sformatf("PLI_THR %0d: watchdog clean", pli_thr[i]), lp.last.watchdog.clean, 1);
        end
        check($sformatf("PLI_THR %0d dump %0d: carrier lock", pli_thr[i], k), stat.carrier_lock, i == 0);
        check($sformatf("PLI_THR %0d dump %0d: armed", pli_thr[i], k), lp.last.armed, i == 0);
        check($sformatf("PLI_THR %0d dump %0d: clean", pli_thr[i], k), lp.last.clean, 1);
        check($sformatf("PLI_THR %0d dump %0d: code lock", pli_thr[i], k), stat.code_lock, i == 0);
        check($sformatf("PLI_THR %0d dump %0d: side peak", pli_thr[i], k), stat.side_peak, 0);
        check($sformatf("PLI_THR %0d dump %0d: recovery", pli_thr[i], k), stat.recovery, 0);
        check($sformatf("PLI_THR %0d dump %0d: trigger", pli_thr[i], k), lp.last.trigger, TRIGGER_NONE);
        check($sformatf("PLI_THR %0d dump %0d: kappa", pli_thr[i], k), lp.kappa(16), k >= 2 ? 8 * (k - 1) : 0);
      end
    end

    // Armed with PLI_THR 16500, P = (-1000, 0) gives pe 32766 and pli 8388096, which clears
    // carrier lock (LOCK_OFF 1). Code lock holds, so the channel stays armed and reports lock.
    boc_channel(lp, 17, 1, 1, 0, 0, 51, 16, 3);
    lp.cfg_write(17, 1'b0, CH_MON1 / 4, 16500);
    lp.session(17, 8'd1, 1'b1, 4'd0);
    lp.process(boc_dump(17, 1, DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("armed: first dump code lock", stat.code_lock, 1);
    for (int k = 1; k <= 3; k++) begin
      dump_rec_t turned;
      turned = boc_dump(17, 1, DUMP_GOOD);
      turned.acc[CORR_P] = '{re: ACC_W'(-1000), im: ACC_W'(0)};
      lp.process(turned, has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("armed: turned dump %0d pli", k), lp.last.pli, 8388096);
      check($sformatf("armed: turned dump %0d carrier lock", k), stat.carrier_lock, 0);
      check($sformatf("armed: turned dump %0d armed", k), lp.last.armed, 1);
      check($sformatf("armed: turned dump %0d code lock", k), stat.code_lock, 1);
      check($sformatf("armed: turned dump %0d side peak", k), stat.side_peak, 0);
    end
  endtask

  // Check the averaged slip test on a BPSK-R pilot channel: SLIP_SHIFT 2, SLIP_THR 12 (3072)
  task automatic check_slip_average();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t marker;
    int p_re [8];
    int p_im [8];
    int want_avg [8];
    bit want_flag [8];
    $display("lp_model_selftest: slip average");
    lp = new(64);
    write_bank(lp, 8, 1'b0, 20000);
    lp.cfg_write(8, 1'b0, CH_MODE / 4, 2);
    lp.cfg_write(8, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | (2 << 12) | 16);
    lp.cfg_write(8, 1'b0, CFG_WORDS + MON_MON2 / 4, 32'h0C00_0000);
    lp.session(8, 8'd1, 1'b1, 4'd0);
    marker = '0;
    marker.kind = REC_MARKER;
    marker.channel = 8;
    marker.session = 1;

    // pe of -2, 9672, 9672, -16386, -16386 and 32766 (a 17-bit difference), then -2 after
    // carrier lock was lost and 9672 after it was set again. Code lock holds, so the channel
    // stays armed and the average runs on: 4599 + (-4601 >>> 2) = 3448, 3448 + (6224 >>> 2) = 5004.
    p_re = '{1000, 3000, 3000, 0, 0, -1000, 1000, 3000};
    p_im = '{0, 4000, 4000, -1000, -1000, 0, 0, 4000};
    want_avg = '{0, 2418, 4231, -924, -4790, 4599, 3448, 5004};
    want_flag = '{0, 0, 1, 0, 1, 1, 1, 1};
    foreach (p_re[k]) begin
      lp.process(make_dump(8, 1, 0, 0, 0, 0, 0, p_re[k], p_im[k], 2048, 512 * 256, 0),
                 has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("slip dump %0d average", k + 1), lp.last.slip_avg, want_avg[k]);
      check($sformatf("slip dump %0d flag", k + 1), lp.last.slip_flag, want_flag[k]);
      check($sformatf("slip dump %0d carrier lock", k + 1), stat.carrier_lock, k != 5);
      check($sformatf("slip dump %0d armed", k + 1), lp.last.armed, 1);
      if (k == 1 || k == 2 || k == 3) begin
        lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
        check($sformatf("record after slip dump %0d", k + 1), mrec.flags[FLAG_CYCLE_SLIP],
              want_flag[k]);
      end
    end

    // SLIP_SHIFT 0 is the single-dump rule
    lp.cfg_write(8, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.session(8, 8'd2, 1'b1, 4'd0);
    lp.process(make_dump(8, 2, 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(make_dump(8, 2, 0, 0, 0, 0, 0, 3000, 4000, 2048, 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("SLIP_SHIFT 0 average is pe", lp.last.slip_avg, 9672);
    check("SLIP_SHIFT 0 flags one dump", lp.last.slip_flag, 1);
  endtask

  // Check the arming of the slip test: carrier lock arms it, a loss of carrier lock alone keeps
  // it armed, and a loss of code lock or a session event disarms it. BPSK-R pilot, LOCK_ON 1,
  // LOCK_OFF 1, AVG_SHIFT 0, SLIP_THR 12 (3072).
  task automatic check_slip_arming();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    int p_re [5];
    int p_im [5];
    int want_avg [5];
    bit want_flag [5];
    bit want_armed [5];
    bit want_code [5];
    bit want_carrier [5];
    $display("lp_model_selftest: slip arming");
    lp = new(64);

    // SLIP_SHIFT 2, PLI_THR 20000. pe of -2 and 9672, then P = 0 (pe 18182, absent) clears
    // code lock: 2418 + (15764 >>> 2) = 6359 is flagged, and the channel is disarmed. The next
    // dump starts from 0 and sets carrier lock again, which arms the dump after it.
    write_bank(lp, 14, 1'b0, 20000);
    lp.cfg_write(14, 1'b0, CH_MODE / 4, 2);
    lp.cfg_write(14, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | (2 << 12) | 16);
    lp.cfg_write(14, 1'b0, CFG_WORDS + MON_MON2 / 4, 32'h0C00_0000);
    lp.session(14, 8'd1, 1'b1, 4'd0);
    p_re = '{1000, 3000, 0, 3000, 3000};
    p_im = '{0, 4000, 0, 4000, 4000};
    want_avg = '{0, 2418, 6359, 0, 2418};
    want_flag = '{0, 0, 1, 0, 0};
    want_armed = '{1, 1, 0, 1, 1};
    want_code = '{1, 1, 0, 1, 1};
    want_carrier = '{1, 1, 0, 1, 1};
    foreach (p_re[k]) begin
      lp.process(make_dump(14, 1, 0, 0, 0, 0, 0, p_re[k], p_im[k], 2048, 512 * 256, 0),
                 has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("disarm dump %0d code lock", k + 1), stat.code_lock, want_code[k]);
      check($sformatf("disarm dump %0d carrier lock", k + 1), stat.carrier_lock, want_carrier[k]);
      check($sformatf("disarm dump %0d average", k + 1), lp.last.slip_avg, want_avg[k]);
      check($sformatf("disarm dump %0d flag", k + 1), lp.last.slip_flag, want_flag[k]);
      check($sformatf("disarm dump %0d armed", k + 1), lp.last.armed, want_armed[k]);
    end

    // A session event disarms: the first dump of the new session flags nothing
    lp.session(14, 8'd2, 1'b1, 4'd0);
    lp.process(make_dump(14, 2, 0, 0, 0, 0, 0, 3000, 4000, 2048, 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("session first dump average", lp.last.slip_avg, 0);
    check("session first dump flag", lp.last.slip_flag, 0);
    check("session first dump armed by carrier lock", lp.last.armed, 1);

    // SLIP_SHIFT 0 and PLI_THR 100 (25600): pe 9672 keeps carrier lock off, so code lock alone
    // does not arm and a phase error far above SLIP_THR is not flagged. pe -2 sets carrier lock,
    // the next 9672 is flagged and clears carrier lock, and the one after is still flagged.
    write_bank(lp, 15, 1'b0, 100);
    lp.cfg_write(15, 1'b0, CH_MODE / 4, 2);
    lp.cfg_write(15, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.cfg_write(15, 1'b0, CFG_WORDS + MON_MON2 / 4, 32'h0C00_0000);
    lp.session(15, 8'd1, 1'b1, 4'd0);
    p_re = '{3000, 3000, 1000, 3000, 3000};
    p_im = '{4000, 4000, 0, 4000, 4000};
    want_avg = '{0, 0, 0, 9672, 9672};
    want_flag = '{0, 0, 0, 1, 1};
    want_armed = '{0, 0, 1, 1, 1};
    want_carrier = '{0, 0, 1, 0, 0};
    foreach (p_re[k]) begin
      lp.process(make_dump(15, 1, 0, 0, 0, 0, 0, p_re[k], p_im[k], 2048, 512 * 256, 0),
                 has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("arm dump %0d code lock", k + 1), stat.code_lock, 1);
      check($sformatf("arm dump %0d carrier lock", k + 1), stat.carrier_lock, want_carrier[k]);
      check($sformatf("arm dump %0d average", k + 1), lp.last.slip_avg, want_avg[k]);
      check($sformatf("arm dump %0d flag", k + 1), lp.last.slip_flag, want_flag[k]);
      check($sformatf("arm dump %0d armed", k + 1), lp.last.armed, want_armed[k]);
    end
  endtask

  // Check the cycle-slip flag of held records: window dumps add theirs, early releases too
  task automatic check_held_slip();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t marker;
    dump_rec_t quiet;
    dump_rec_t turn;
    $display("lp_model_selftest: held records and slips");
    lp = new(64);
    boc_channel(lp, 9, 1, 1, 0, 2, 0, 255, 200);
    lp.cfg_write(9, 1'b0, CFG_WORDS + MON_MON2 / 4, {8'd12, 8'd200, 8'd255, 8'd0});
    lp.session(9, 8'd1, 1'b1, 4'd0);
    quiet = make_dump(9, 1, 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0);
    turn = make_dump(9, 1, 0, 0, 0, 0, 0, 3000, 4000, 2048, 512 * 256, 0);
    marker = '0;
    marker.kind = REC_MARKER;
    marker.channel = 9;
    marker.session = 1;
    lp.process(quiet, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("held slip: carrier lock", stat.carrier_lock, 1);

    // The second window dump slips and releases the record with the flag
    marker.sample = SAMPLE_TAG_W'(100);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(quiet, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(turn, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("slip in the window releases", has_rec, 1);
    check("slip in the window sets the flag", mrec.flags[FLAG_CYCLE_SLIP], 1);
    check("slip in the window, code lock", mrec.flags[FLAG_CODE_LOCK], 1);

    // The next record carries the same slip in its marker's flag
    marker.sample = SAMPLE_TAG_W'(200);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(quiet, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(quiet, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("marker slip released", has_rec, 1);
    check("marker slip flag", mrec.flags[FLAG_CYCLE_SLIP], 1);

    // A second marker releases a quiet record early without the flag
    marker.sample = SAMPLE_TAG_W'(300);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.process(quiet, has_upd, upd, has_stat, stat, has_rec, mrec);
    marker.sample = SAMPLE_TAG_W'(400);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("early release of a quiet record", mrec.sample, 300);
    check("early release of a quiet record, no slip", mrec.flags[FLAG_CYCLE_SLIP], 0);

    // A session event releases a record with the slip of the window dump seen so far
    lp.process(turn, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.session(9, 8'd2, 1'b1, 4'd0);
    check("session release", lp.released.size(), 1);
    mrec = lp.released.pop_front();
    check("session release of the held marker", mrec.sample, 400);
    check("session release carries the window slip", mrec.flags[FLAG_CYCLE_SLIP], 1);
    check("session release sets the side-peak flag", mrec.flags[FLAG_SIDE_PEAK], 1);
  endtask

  // Check the C/N0 floor at its edge, and that a loss of code lock while settling starts no recovery
  task automatic check_floor_and_loss();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t absent;
    $display("lp_model_selftest: C/N0 floor and loss of lock");
    lp = new(64);

    // C/N0 of the good dump: q = L(pp - nf) - L(nf) + L(38400000) - L(2048) = 4490, 13522
    for (int floor_db = 52; floor_db <= 53; floor_db++) begin
      boc_channel(lp, 11, 1, 1, 0, 0, 51, 16, 3);
      lp.cfg_write(11, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'(floor_db), 8'd10, 8'd10, 8'd200});
      lp.session(11, 8'(floor_db), 1'b1, 4'd0);
      lp.process(boc_dump(11, 8'(floor_db), DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("floor %0d: C/N0", floor_db), stat.cn0, 13522);
      check($sformatf("floor %0d: code lock", floor_db), stat.code_lock, floor_db == 52);
      check($sformatf("floor %0d: side peak", floor_db), stat.side_peak, floor_db == 53);
      check($sformatf("floor %0d: presence lock", floor_db), lp.presence_lock(11), 1);
    end

    // LOCK_ON 1 and LOCK_OFF 1: an absent dump clears code lock at once
    absent = make_dump(12, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 512 * 256, 0);
    for (int settle = 0; settle <= 4; settle += 4) begin
      boc_channel(lp, 12, 1, 1, settle, 0, 0, 255, 200);
      lp.session(12, 8'(settle + 1), 1'b1, 4'd0);
      absent.session = 8'(settle + 1);
      lp.process(boc_dump(12, 8'(settle + 1), DUMP_GOOD), has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("SETTLE %0d: presence lock", settle), lp.presence_lock(12), 1);
      lp.process(absent, has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("SETTLE %0d: lock lost", settle), lp.presence_lock(12), 0);
      check($sformatf("SETTLE %0d: recovery on the loss", settle), stat.recovery, settle == 0);
      check($sformatf("SETTLE %0d: trigger", settle), lp.last.trigger,
            settle == 0 ? TRIGGER_LOST : TRIGGER_NONE);
    end
  endtask

  // Check held BPSK-R records: window release, early release without the side-peak flag
  task automatic check_bpsk_held();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t present;
    dump_rec_t absent;
    dump_rec_t marker;
    $display("lp_model_selftest: held BPSK-R records");
    lp = new(64);
    write_bank(lp, 13, 1'b0, 20000 | (2 << 16));
    lp.cfg_write(13, 1'b0, CH_MODE / 4, 2);
    lp.cfg_write(13, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.session(13, 8'd1, 1'b1, 4'd0);
    present = make_dump(13, 1, 0, 0, 0, 0, 0, 1000, 0, 2048, 512 * 256, 0);
    absent = make_dump(13, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 512 * 256, 0);
    marker = '0;
    marker.kind = REC_MARKER;
    marker.channel = 13;
    marker.session = 1;
    present.sample = SAMPLE_TAG_W'(1000);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    present.sample = SAMPLE_TAG_W'(2000);
    absent.sample = SAMPLE_TAG_W'(3000);

    // Held over two dumps, the second of which loses the lock
    marker.sample = SAMPLE_TAG_W'(1100);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("BPSK-R marker held", has_rec, 0);
    lp.process(present, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("BPSK-R one window dump keeps it", has_rec, 0);
    lp.process(absent, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("BPSK-R window release", has_rec, 1);
    check("BPSK-R window release loses code lock", mrec.flags[FLAG_CODE_LOCK], 0);
    check("BPSK-R window release keeps the lock time", mrec.lock_time, 100);
    check("BPSK-R window release, no side peak", mrec.flags[FLAG_SIDE_PEAK], 0);

    // A second marker releases early without the side-peak flag
    marker.sample = SAMPLE_TAG_W'(3200);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    marker.sample = SAMPLE_TAG_W'(3300);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("BPSK-R early release", has_rec, 1);
    check("BPSK-R early release of the first", mrec.sample, 3200);
    check("BPSK-R early release, no side peak", mrec.flags[FLAG_SIDE_PEAK], 0);
  endtask

  // Check held sine-BOC records: a second marker releases the held one, then is held itself
  task automatic check_held_records();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t dump;
    dump_rec_t marker;
    $display("lp_model_selftest: held records");
    lp = new(64);
    write_bank(lp, 50, 1'b0, 20000 | (2 << 16));
    lp.cfg_write(50, 1'b0, CH_MODE / 4, 32'h23);
    lp.cfg_write(50, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.cfg_write(50, 1'b0, CFG_WORDS + MON_MON2 / 4, {8'd255, 8'd200, 8'd255, 8'd0});
    lp.cfg_write(50, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'd0, 8'd10, 8'd10, 8'd200});
    lp.session(50, 8'd1, 1'b1, 4'd0);
    dump = make_dump(50, 1, 0, 0, 0, 0, 0, 1 << 20, 0, 2048, 60 * 512 * 256, 0);
    dump.sample = SAMPLE_TAG_W'(1000);
    lp.process(dump, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("locked before the markers", stat.code_lock, 1);
    marker = '0;
    marker.kind = REC_MARKER;
    marker.channel = 50;
    marker.session = 1;

    // First marker held, second releases it early and is held
    marker.sample = SAMPLE_TAG_W'(1100);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("first marker held", has_rec, 0);
    marker.sample = SAMPLE_TAG_W'(1200);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("second marker releases one record", has_rec, 1);
    check("released record is the first marker's", mrec.sample, 1100);
    check("early release sets the side-peak flag", mrec.flags[FLAG_SIDE_PEAK], 1);
    check("early release keeps the marker's code lock", mrec.flags[FLAG_CODE_LOCK], 1);
    check("second marker now held", lp.held_record(50), 1);

    // Its window of two dumps releases it with the flags of those dumps
    dump.sample = SAMPLE_TAG_W'(3000);
    lp.process(dump, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("one window dump keeps it held", has_rec, 0);
    dump.sample = SAMPLE_TAG_W'(5000);
    lp.process(dump, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("window release", has_rec, 1);
    check("window release of the second marker", mrec.sample, 1200);
    check("window release without side peak", mrec.flags[FLAG_SIDE_PEAK], 0);
    check("window release with code lock", mrec.flags[FLAG_CODE_LOCK], 1);

    // A session event releases a held record, and the new session's marker is held afresh
    marker.sample = SAMPLE_TAG_W'(5100);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    lp.session(50, 8'd2, 1'b1, 4'd0);
    check("session event releases one record", lp.released.size(), 1);
    mrec = lp.released.pop_front();
    check("session release of the held marker", mrec.sample, 5100);
    check("session release sets the side-peak flag", mrec.flags[FLAG_SIDE_PEAK], 1);
    marker.session = 2;
    marker.sample = SAMPLE_TAG_W'(5200);
    lp.process(marker, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("new session marker held", has_rec, 0);
    check("new session marker held, nothing queued", lp.released.size(), 0);
  endtask

  // Check the 24-bit aiding scale against the 16-bit one on the same loop
  task automatic check_aid_scale();
    spt_lp_model lp;
    int want_rate[2];
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    $display("lp_model_selftest: aiding scale");
    lp = new(64);
    write_bank(lp, 12, 1'b0, 20000);
    lp.cfg_write(12, 1'b0, CH_AID / 4, 32'hAB02_39E1);
    lp.session(12, 8'd3, 1'b1, 4'd0);

    // Rates of the filter steps with aid -1067 and -1241 (scale 145889) in place of -80 and -93
    want_rate = '{114432669 + 80 - 1067, 114432807 + 93 - 1241};
    lp.process(make_dump(12, 3, 0, 300000, 20000, 200000, 15000, 500000, 30000, 38400,
                         60 * 512 * 256, -123456), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("scale 145889 step 1 carrier rate", upd.carrier_rate, -122689);
    check("scale 145889 step 1 code rate", longint'(upd.code_rate), want_rate[0]);
    lp.process(make_dump(12, 3, 0, 310000, -20000, 190000, 15000, -40000, 520000, 38400,
                         60 * 512 * 256, -123456), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("scale 145889 step 2 carrier rate", upd.carrier_rate, -142675);
    check("scale 145889 step 2 code rate", longint'(upd.code_rate), want_rate[1]);

    // The largest scale gives aid = crate for a crate of -122689
    lp = new(64);
    write_bank(lp, 12, 1'b0, 20000);
    lp.cfg_write(12, 1'b0, CH_AID / 4, 32'h00FF_FFFF);
    lp.session(12, 8'd3, 1'b1, 4'd0);
    lp.process(make_dump(12, 3, 0, 300000, 20000, 200000, 15000, 500000, 30000, 38400,
                         60 * 512 * 256, -123456), has_upd, upd, has_stat, stat, has_rec, mrec);
    check("scale 2^24 - 1 code rate", longint'(upd.code_rate), 114432669 + 80 - 122689);
  endtask

  initial begin
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t rec;

    // Check the CORDIC on the axes and at the corner
    $display("lp_model_selftest: CORDIC");
    check_cordic(1000, 0, 1648, -2);
    check_cordic(0, -1000, 1648, -16386);
    check_cordic(-1000, 0, 1648, 32766);
    check_cordic(0, 1000, 1647, 16388);
    check_cordic(3000, 4000, 8235, 9672);
    check_cordic(0, 0, 0, 18182);
    check_cordic(-(1 << 27), -(1 << 27), 312575732, -24578);
    check_cordic_real(20000);

    // Check the logarithm and the divider
    $display("lp_model_selftest: L(x) and divider");
    check("L(38400000)", log_code(38400000), 6436);
    check("L(1)", log_code(1), 0);
    check("L(255)", log_code(255), 2046);
    check("L(256)", log_code(256), 2048);
    check("L(511)", log_code(511), 2303);
    check("L(2^63)", log_code(64'h8000_0000_0000_0000), 63 * 256);
    check("D(1000, 600)", code_disc(1000, 600), 8192);
    check("D(600, 1000)", code_disc(600, 1000), -8192);
    check("D(5, 0)", code_disc(5, 0), 32767);
    check("D(0, 0)", code_disc(0, 0), 0);
    check("D(123457, 98765)", code_disc(123457, 98765), 3640);
    check("w(16384)", costas_fold(16384), -16384);
    check("w(-16385)", costas_fold(-16385), 16383);
    check("w(-16384)", costas_fold(-16384), -16384);
    check("T(m=40000 s=9, -3)", coef_term((9 << 16) | 40000, -3), -61440000);
    check("T(m=65535 s=31, -32768)", coef_term((31 << 16) | 65535, -32768), -(longint'(65535) << 46));

    // Check filter steps of one session, first dump included
    $display("lp_model_selftest: filter steps");
    lp = new(64);
    write_bank(lp, 9, 1'b1, 20000);
    lp.session(9, 8'd3, 1'b1, 4'd5);
    check_step(lp, make_dump(9, 3, 5, 300000, 20000, 200000, 15000, 500000, 30000, 38400,
                             60 * 512 * 256, -123456),
               1, -122689, 114432669, 14841, 0, 0, -64'sd2071197873456, 64'sd18323200);
    check_step(lp, make_dump(9, 3, 5, 310000, -20000, 190000, 15000, -40000, 520000, 38400,
                             60 * 512 * 256, -123456),
               2, -142675, 114432807, 15534, 1, 0, -64'sd2074558554896, 64'sd40297600);
    check_step(lp, make_dump(9, 3, 5, 280000, 25000, 230000, -9000, -510000, -30000, 38400,
                             61 * 512 * 256, -123000),
               3, -123217, 114432108, 15784, 1, 1, -64'sd2073517500856, 64'sd44867200);
    check_step(lp, make_dump(9, 3, 5, 280000, 25000, 230000, -9000, 40000, -500000, 38400,
                             61 * 512 * 256, -123000),
               4, -133184, 114432102, 15974, 1, 1, -64'sd2075213754616, 64'sd49436800);

    // Check the record completion and the session filter
    $display("lp_model_selftest: markers and sessions");
    rec = '0;
    rec.kind = REC_MARKER;
    rec.channel = 9;
    rec.session = 3;
    rec.gen = 5;
    rec.sample = {32'd101, 9'd3};
    rec.code_chip = 77;
    rec.corr_count = 12345;
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("marker gives a record", has_rec, 1);
    check("marker gives no update", has_upd, 0);
    check("record C/N0", mrec.cn0, 15974);
    check("record flags", mrec.flags, 16'h0003);
    check("record chip", mrec.code_chip, 77);
    check("record ccount", mrec.corr_count, 12345);
    check("record lock time from the dump of step 2", mrec.lock_time, 498);
    rec.session = 2;
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("stale marker dropped", has_rec, 0);
    lp.session(9, 8'd4, 1'b0, 4'd5);
    rec.session = 4;
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("marker of an idle channel dropped", has_rec, 0);

    // Check C/N0 of zero and the lock hysteresis on a fresh channel
    $display("lp_model_selftest: monitor hysteresis");
    write_bank(lp, 20, 1'b0, 20000);
    lp.cfg_write(20, 1'b0, CH_MON0 / 4, (2 << 24) | (1 << 16) | (0 << 8) | 16);
    lp.cfg_write(20, 1'b0, CH_MODE / 4, 2);
    lp.session(20, 8'd1, 1'b1, 4'd0);
    lp.process(make_dump(20, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 60 * 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("noise dump C/N0", stat.cn0, 0);
    check("noise dump code lock", stat.code_lock, 0);
    lp.process(make_dump(20, 1, 0, 0, 0, 0, 0, 1 << 20, 0, 2048, 60 * 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("signal dump code lock", stat.code_lock, 1);
    check("signal dump carrier lock (pilot, pe 0)", stat.carrier_lock, 1);
    lp.process(make_dump(20, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 60 * 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("one absent dump keeps code lock", stat.code_lock, 1);
    lp.process(make_dump(20, 1, 0, 0, 0, 0, 0, 0, 0, 2048, 60 * 512 * 256, 0),
               has_upd, upd, has_stat, stat, has_rec, mrec);
    check("two absent dumps clear code lock", stat.code_lock, 0);
    check("carrier lock follows code lock", stat.carrier_lock, 0);
    rec.channel = 20;
    rec.session = 1;
    rec.gen = 0;
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("pilot flag from the marker's generation", mrec.flags[FLAG_PILOT], 1);
    check("lock time after the lock is lost", mrec.lock_time, 0);

    check_boc_arithmetic();
    check_recovery_steps();
    check_lock_time();
    check_aid_scale();
    check_noise_floor();
    check_test_edges();
    check_averages();
    check_test_counts();
    check_carrier_condition();
    check_slip_average();
    check_slip_arming();
    check_held_slip();
    check_floor_and_loss();
    check_bpsk_held();
    check_held_records();

    $display("lp_model_selftest: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
