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

  // Check that a recovery clears the watchdog and holds it at 0 until tracking resumes
  task automatic check_watchdog_recovery();
    spt_lp_model lp;
    bit has_upd;
    bit has_stat;
    bit has_rec;
    nco_upd_t upd;
    lp_status_t stat;
    meas_rec_t mrec;
    dump_rec_t rec;
    int recovery_dumps;
    $display("lp_model_selftest: watchdog across a recovery");
    lp = new(64);
    write_bank(lp, 40, 1'b0, 20000);
    lp.cfg_write(40, 1'b0, CH_MODE / 4, 32'h23);
    lp.cfg_write(40, 1'b0, CH_MON0 / 4, (1 << 24) | (1 << 16) | 16);
    lp.cfg_write(40, 1'b0, CFG_WORDS + MON_MON2 / 4, {8'd255, 8'd3, 8'd16, 8'd0});
    lp.cfg_write(40, 1'b0, CFG_WORDS + MON_REC0 / 4, {4'd4, 4'd1, 8'd3, 16'h8000});
    lp.cfg_write(40, 1'b0, CFG_WORDS + MON_REC1 / 4, {8'd0, 8'd10, 8'd10, 8'd200});
    lp.session(40, 8'd1, 1'b1, 4'd0);

    // Every dump is side-high: VE twice P, signal present, energy test off
    rec = make_dump(40, 1, 0, 0, 0, 0, 0, 1 << 20, 0, 2048, 60 * 512 * 256, 0);
    rec.acc[CORR_VE] = '{re: ACC_W'(1 << 21), im: ACC_W'(0)};
    for (int k = 1; k <= 2; k++) begin
      lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      check($sformatf("side-high dump %0d counts up", k), lp.last.side_count, k);
      check($sformatf("side-high dump %0d side peak", k), stat.side_peak, 1);
      check($sformatf("side-high dump %0d no recovery", k), stat.recovery, 0);
    end

    // The third trips the watchdog; its flag shows the trip, then the count is cleared
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("trip dump starts a recovery", stat.recovery, 1);
    check("trip dump side peak", stat.side_peak, 1);
    check("trip dump clears the count", lp.last.side_count, 0);
    check("trip dump steps to the first offset", upd.code_step, -64'sd6442450944);

    // Side-high dumps of the sweep and the return are not counted
    recovery_dumps = 0;
    while (lp.in_recovery(40) && recovery_dumps < 20) begin
      lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      recovery_dumps++;
      check($sformatf("recovery dump %0d count held at 0", recovery_dumps), lp.last.side_count, 0);
      // The return dump restarts the energy test tripped, which flags it
      check($sformatf("recovery dump %0d side peak", recovery_dumps), stat.side_peak,
            lp.in_recovery(40) ? 0 : 1);
    end
    check("dumps from the trip to the end of the return", recovery_dumps, 8);

    // The first dump after the return starts from a clean watchdog
    lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
    check("first dump after the return counts from 0", lp.last.side_count, 1);
    check("first dump after the return in tracking", stat.recovery, 0);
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
    check_watchdog_recovery();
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
