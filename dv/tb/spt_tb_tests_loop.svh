// Tracking and timing tests

// Tracking of BPSK-R(1) or (10): handover with errors, loops close, model agrees
class spt_test_track extends spt_test;
  bit          fast_code;
  bit          multipath;
  int unsigned run_blocks;
  spt_chan     chans[$];

  function new(spt_env env, string name, bit fast_code, bit multipath, int unsigned run_blocks);
    super.new(env, name);
    this.fast_code = fast_code;
    this.multipath = multipath;
    this.run_blocks = run_blocks;
    max_cycles = longint'(run_blocks + 40) * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan_scn scn;
    int unsigned channels[2];
    int unsigned lock_from;
    channels = '{1, 6};
    if (env.num_engines > 1) channels[1] = CHANNELS_PER_ENGINE + 6;
    reset_dut();

    // Two channels on engine 0, one pilot and one data
    foreach (channels[k]) begin
      spt_chan ch;
      scn = new();
      if (!scn.randomize() with {
            fast_code == local::fast_code;
            pilot == (k == 0);
            mp_on == local::multipath;
          })
        $fatal(1, "scenario randomization failed");
      ch = make_channel(channels[k], scn, gains_wide(), gains_track());
      note(scn_str(ch));
      setup_channel(ch);
      chans.push_back(ch);
    end
    foreach (chans[k]) start_channel(chans[k], 2);
    setup_meas(2 * BLOCK_SAMPLES + 300, 3 * BLOCK_SAMPLES);
    env.start_intake();
    stop_reads = 1'b0;
    fork
      background_reads('{channels[0], channels[1]});
    join_none

    // Mid-run commit of new tracking gains on the first channel, late in a block
    env.wait_blocks(run_blocks / 2);
    env.wait_late_window();
    begin
      spt_chan ch;
      ch = chans[0];
      ch.set_gains(CH_COEF_TRACK / 4, gains(0.10, 0.006, 0.0, fast_code ? 0.05 : 0.12, 0.0), ch.slope);
      for (int w = CH_COEF_TRACK / 4; w < CH_COEF_TRACK / 4 + NUM_COEF; w++)
        env.wr(chan_addr(ch.channel, 4 * w), ch.cfg[w]);
      command(ch.channel, OP_COMMIT);
      begin
        logic [31:0] status;
        env.rd(chan_addr(ch.channel, CH_COMMAND), status);
        check(status[1], "COMMIT_BUSY clear right after a commit on a running channel");
        note($sformatf("commit on channel %0d: status %08h", ch.channel, status));
      end
    end
    begin
      logic [31:0] status;
      for (int k = 0; k < 12; k++) begin
        env.wait_late_window();
        env.rd(chan_addr(chans[0].channel, CH_COMMAND), status);
        read_channel_state('{channels[0], channels[1]});
      end
      check(!status[1], "COMMIT_BUSY still set 12 blocks after the commit");
    end

    env.wait_blocks(run_blocks - run_blocks / 2 - 13);
    stop_reads = 1'b1;
    wait fork;
    env.drain();
    read_channel_state('{channels[0], channels[1]});

    // Physics: loops settled, code error small without multipath, lock kept
    foreach (chans[k]) begin
      trace_errors(chans[k]);
      report_track(chans[k], 6, 0.05, !multipath);
      lock_from = 0;
      for (int r = 0; r < env.sb.seen_rec[chans[k].channel].size(); r++) begin
        meas_rec_t rec;
        rec = env.sb.seen_rec[chans[k].channel][r];
        if (lock_from == 0 && rec.flags[FLAG_CODE_LOCK] && rec.flags[FLAG_CARRIER_LOCK]) lock_from = r + 1;
        if (lock_from != 0)
          check(rec.flags[FLAG_CODE_LOCK] && rec.flags[FLAG_CARRIER_LOCK],
                $sformatf("channel %0d lost lock at record %0d (flags %04h)", chans[k].channel, r, rec.flags));
      end
      check(lock_from != 0 && lock_from <= env.sb.seen_rec[chans[k].channel].size() / 2,
            $sformatf("channel %0d: lock from record %0d of %0d", chans[k].channel, lock_from,
                      env.sb.seen_rec[chans[k].channel].size()));
      check(env.sb.seen_rec[chans[k].channel].size() > 0 &&
            env.sb.seen_rec[chans[k].channel][0].flags[FLAG_PILOT] == chans[k].scn.pilot,
            $sformatf("channel %0d: pilot flag", chans[k].channel));
      check_lock_time(chans[k], int'(lock_from) - 1);
    end
  endtask
endclass

// One and then two channels on an engine; every sample correlated once
class spt_test_one_two extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 190 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan_scn scn;
    spt_chan a, b;
    int unsigned start_of[NUM_CHANNELS][int unsigned];
    int unsigned fill;
    reset_dut();
    scn = new();
    if (!scn.randomize() with { fast_code == 0; pilot == 1; }) $fatal(1, "scenario randomization failed");
    a = make_channel(2, scn, gains_wide(), gains_track());
    scn = new();
    if (!scn.randomize() with { fast_code == 1; pilot == 0; }) $fatal(1, "scenario randomization failed");
    b = make_channel(5, scn, gains_wide(), gains_track());
    note(scn_str(a));
    note(scn_str(b));
    setup_channel(a);
    setup_channel(b);
    setup_meas(2 * BLOCK_SAMPLES + 77, 2 * BLOCK_SAMPLES + 111);

    // Channel a alone
    start_channel(a, 2);
    start_of[a.channel][1] = 2 * BLOCK_SAMPLES;
    env.start_intake();
    env.wait_blocks(30);

    // Channel b joins
    fill = int'(env.model.fill_block());
    start_channel(b, fill + 2);
    start_of[b.channel][1] = (fill + 2) * BLOCK_SAMPLES;
    env.wait_blocks(40);

    // START on the running channel b: the old session runs on until the start block
    env.wait_late_window();
    fill = int'(env.model.fill_block());
    start_channel(b, fill + 3);
    start_of[b.channel][2] = (fill + 3) * BLOCK_SAMPLES;
    env.wait_blocks(12);

    // Stop a late in a block, then restart it
    env.wait_late_window();
    read_channel_state('{a.channel, b.channel});
    command(a.channel, OP_STOP);
    env.wait_blocks(2);
    env.wait_late_window();
    read_channel_state('{a.channel, b.channel});

    // Measurement sequence restarted from a sample already handed over
    env.wait_offset(150);
    setup_meas(env.model.sample_count - 5000, 1400);
    env.wait_blocks(8);
    fill = int'(env.model.fill_block());
    start_channel(a, fill + 3);
    start_of[a.channel][3] = (fill + 3) * BLOCK_SAMPLES;
    for (int k = 0; k < 25; k++) begin
      env.wait_late_window();
      read_channel_state('{a.channel, b.channel});
    end
    env.drain();

    // ccount at S is S minus the start sample of the record's session
    foreach (start_of[c]) begin
      int unsigned n;
      if (start_of[c].size() == 0) continue;
      n = 0;
      for (int k = 0; k < env.sb.seen_rec[c].size(); k++) begin
        meas_rec_t r;
        longint s;
        r = env.sb.seen_rec[c][k];
        s = longint'(r.sample[SAMPLE_TAG_W-1:OFFSET_W]) * BLOCK_SAMPLES + longint'(r.sample[OFFSET_W-1:0]);
        if (!start_of[c].exists(r.session)) begin
          check(0, $sformatf("channel %0d: record of session %0d", c, r.session));
        end else begin
          check(r.corr_count == 32'(s - longint'(start_of[c][r.session])),
                $sformatf("channel %0d sample %0d: ccount %0d, S minus start %0d", c, s, r.corr_count,
                          s - longint'(start_of[c][r.session])));
          n++;
        end
      end
      check(n >= 8, $sformatf("channel %0d: only %0d records", c, n));
      note($sformatf("channel %0d: %0d records checked for ccount", c, n));
    end
    // Channel a restarted late and need not have locked again
    report_track(b, 3, 0.05, 1'b0);
  endtask
endclass

// Epoch samples on the first and last sample of a block, open loops
class spt_test_dump_edges extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 60 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  // Handover that puts the first epoch sample at sample first_e, for code rate r
  function longint place(spt_chan ch, longint n0, longint first_e, longint r, longint doppler_hz);
    longint m1, x, to_go, frac, chip, two32;
    real p0;
    two32 = 64'sd1 <<< 32;
    m1 = first_e - n0;
    x = m1 * r - r / 2;
    to_go = (x + two32 - 1) / two32;
    frac = to_go * two32 - x;
    if (frac == two32) begin
      frac = 0;
      to_go--;
    end
    chip = longint'(ch.epoch_len) - to_go;
    ch.start_block = int'(n0 / BLOCK_SAMPLES);
    ch.set_handover(ch.start_block, chip, frac, r, 0, real'(doppler_hz) / SAMPLE_RATE, 0);
    p0 = real'(chip) + real'(frac) / TWO_POW_32;
    ch.sig.code_phase0 = p0 + real'(ch.code_len) * 1000.0 - real'(r) / TWO_POW_32 * real'(n0);
    ch.sig.carrier_phase0 = -real'(doppler_hz) / SAMPLE_RATE * real'(n0);
    return x;
  endfunction

  virtual task run();
    spt_chan_scn scn;
    spt_chan ch[3];
    longint x[3], r, n0, first_e[3], e1, e2;
    longint two32;
    longint predicted[3][$];
    int unsigned edge0, edge511;
    two32 = 64'sd1 <<< 32;
    reset_dut();

    // Code rate making an epoch 2047.5 samples
    r = longint'(63.0 * TWO_POW_32 / 2047.5 + 0.5);
    n0 = 2 * BLOCK_SAMPLES;
    first_e[0] = 4 * BLOCK_SAMPLES;
    first_e[1] = 4 * BLOCK_SAMPLES + 511;
    first_e[2] = 3 * BLOCK_SAMPLES + 200;
    foreach (ch[k]) begin
      scn = new();
      if (!scn.randomize() with { fast_code == 0; two_epochs == 0; sec_len == 0; pilot == 1; doppler_hz == 1000 * k - 900; })
        $fatal(1, "scenario randomization failed");
      ch[k] = make_channel(k, scn, gains_open(), gains_open());
      ch[k].sig.chip_rate = real'(r) / TWO_POW_32 * SAMPLE_RATE;
      ch[k].sig.carrier_freq = 1.0e30;
      ch[k].chips_per_sample = real'(r) / TWO_POW_32;
      ch[k].set_nbw();
      ch[k].cfg[CH_CODE_NOMINAL / 4] = 32'(r);
      ch[k].cfg[CH_AID / 4] = '0;
      x[k] = place(ch[k], n0, first_e[k], r, scn.doppler_hz);
      for (int j = 1; j <= 8; j++) predicted[k].push_back(n0 + (x[k] + longint'(j - 1) * 63 * two32 + r - 1) / r);
      note($sformatf("channel %0d: epoch samples from %0d:%0d, then every %0d or %0d", k,
                     predicted[k][0] / BLOCK_SAMPLES, predicted[k][0] % BLOCK_SAMPLES,
                     predicted[k][1] - predicted[k][0], predicted[k][2] - predicted[k][1]));
      setup_channel(ch[k]);
      write_handover(ch[k]);
      command(k, OP_START);
    end

    // Markers on dumps at both block edges
    e1 = predicted[0][0];
    e2 = predicted[0][1];
    setup_meas(e1, int'(e2 - e1));
    env.start_intake();
    env.wait_blocks(24);
    env.drain();

    // Observed epoch samples against the prediction
    edge0 = 0;
    edge511 = 0;
    foreach (ch[k]) begin
      int unsigned n;
      n = env.sb.seen_dump_tags[k].size();
      check(n >= 4, $sformatf("channel %0d: %0d dumps", k, n));
      for (int j = 0; j < n && j < predicted[k].size(); j++) begin
        logic [SAMPLE_TAG_W-1:0] t;
        longint s;
        t = env.sb.seen_dump_tags[k][j];
        s = longint'(t[SAMPLE_TAG_W-1:OFFSET_W]) * BLOCK_SAMPLES + longint'(t[OFFSET_W-1:0]);
        check(s == predicted[k][j], $sformatf("channel %0d dump %0d at %0d, predicted %0d", k, j, s,
                                              predicted[k][j]));
        if (s % BLOCK_SAMPLES == 0) edge0++;
        if (s % BLOCK_SAMPLES == BLOCK_SAMPLES - 1) edge511++;
      end
    end
    check(edge0 >= 1 && edge511 >= 2, $sformatf("edge dumps: %0d at offset 0, %0d at 511", edge0, edge511));
    check(env.sb.seen_rec[0].size() >= 4, "markers on channel 0");
    note($sformatf("%0d dumps at offset 0, %0d at offset 511; %0d records on channel 0", edge0, edge511,
                   env.sb.seen_rec[0].size()));
  endtask
endclass

// Block tags wrapping at 2^32 under a running channel and the measurement sequence
class spt_test_tag_wrap extends spt_test;
  function new(spt_env env, string name);
    super.new(env, name);
    max_cycles = 70 * BLOCK_SAMPLES * CYCLES_PER_SAMPLE;
  endfunction

  virtual task run();
    spt_chan_scn scn;
    spt_chan ch[2];
    longint unsigned first;
    logic [31:0] data;
    reset_dut();

    // Counter preset six blocks before the tag wraps, intake still off
    first = (64'd1 << 41) - 6 * BLOCK_SAMPLES;
    env.wr(REG_SAMPLE_COUNT_LO, first[31:0]);
    env.wr(REG_SAMPLE_COUNT_HI, first[63:32]);
    env.rd(REG_SAMPLE_COUNT_LO, data);
    env.rd(REG_SAMPLE_COUNT_HI, data);
    env.rd(REG_FILL_BLOCK, data);
    env.synth.restart(longint'(first));
    foreach (ch[k]) begin
      scn = new();
      if (!scn.randomize() with { fast_code == k; }) $fatal(1, "scenario randomization failed");
      ch[k] = make_channel(3 + k, scn, gains_wide(), gains_track());
      note(scn_str(ch[k]));
      setup_channel(ch[k]);
    end

    // START late across the wrap is refused; a start block past the wrap is taken
    ch[0].handover(32'hFFFF_FFF9);
    write_handover(ch[0]);
    command(ch[0].channel, OP_START);
    env.rd(chan_addr(ch[0].channel, CH_COMMAND), data);
    check(data[7:4] == CAUSE_START_LATE, $sformatf("START for a block before the fill block: status %08h", data));
    start_channel(ch[0], 32'hFFFF_FFFC);
    start_channel(ch[1], 32'h0000_0001);
    setup_meas(first + 3 * BLOCK_SAMPLES + 17, 700);
    env.start_intake();
    env.wait_blocks(40);
    env.drain();
    read_channel_state('{ch[0].channel, ch[1].channel});
    env.rd(REG_FILL_BLOCK, data);
    foreach (ch[k]) begin
      int unsigned n;
      n = env.sb.seen_rec[ch[k].channel].size();
      check(n >= 20, $sformatf("channel %0d: %0d records", ch[k].channel, n));
      if (n > 0) begin
        meas_rec_t r;
        longint start;
        r = env.sb.seen_rec[ch[k].channel][n - 1];
        start = k == 0 ? -4 * BLOCK_SAMPLES : BLOCK_SAMPLES;
        check(r.corr_count == 32'(longint'(r.sample[SAMPLE_TAG_W-1:OFFSET_W]) * BLOCK_SAMPLES +
                                  longint'(r.sample[OFFSET_W-1:0]) - start),
              $sformatf("channel %0d: ccount %0d at %0d:%0d", ch[k].channel, r.corr_count,
                        r.sample[SAMPLE_TAG_W-1:OFFSET_W], r.sample[OFFSET_W-1:0]));
        note($sformatf("channel %0d: %0d records, last at block %0d", ch[k].channel, n,
                       r.sample[SAMPLE_TAG_W-1:OFFSET_W]));
      end
    end
  endtask
endclass

// Loop orders and noise bandwidths (Hz) of one coefficient set; order 0 leaves a loop out
typedef struct {
  int  pll_order;
  real pll_bw;
  int  fll_order;
  real fll_bw;
  int  dll_order;
  real dll_bw;
} loop_bw_t;

function automatic loop_bw_t loop_bw(int pll_order, real pll_bw, int fll_order, real fll_bw, int dll_order,
                                     real dll_bw);
  loop_bw_t b;
  b.pll_order = pll_order;
  b.pll_bw = pll_bw;
  b.fll_order = fll_order;
  b.fll_bw = fll_bw;
  b.dll_order = dll_order;
  b.dll_bw = dll_bw;
  return b;
endfunction

function automatic loop_bw_t scale_bw(loop_bw_t b, real factor);
  b.pll_bw *= factor;
  b.fll_bw *= factor;
  b.dll_bw *= factor;
  return b;
endfunction

function automatic string bw_str(loop_bw_t b);
  return $sformatf("PLL order %0d %0.1f Hz, FLL order %0d %0.1f Hz, DLL order %0d %0.2f Hz", b.pll_order, b.pll_bw,
                   b.fll_order, b.fll_bw, b.dll_order, b.dll_bw);
endfunction

// Path gains of a loop filter updated every t seconds, from the usual analog
// designs: first order w0 = 4 Bn; second order w0 = Bn / 0.53 with a2 = 1.414;
// third order w0 = Bn / 0.7845 with a3 = 1.1 and b3 = 2.4. Each integrator
// advances by its input times t once per update, so the gains are the powers
// of w0 t. g1 feeds the output, g2 the first integrator and g3 the second.
function automatic void loop_gains(int order, real bw, real t, output real g1, output real g2, output real g3);
  real w;
  g1 = 0.0;
  g2 = 0.0;
  g3 = 0.0;
  case (order)
    1: g1 = 4.0 * bw * t;
    2: begin
      w = bw / 0.53 * t;
      g1 = 1.414 * w;
      g2 = w * w;
    end
    3: begin
      w = bw / 0.7845 * t;
      g1 = 2.4 * w;
      g2 = 1.1 * w * w;
      g3 = w * w * w;
    end
    default: ;
  endcase
endfunction

// Coefficient words of one set. A carrier coefficient of g 2^40 / N (N samples an
// integration) moves the carrier rate by g cycles per integration for each cycle
// of phase error, and a frequency error is the phase change over one
// integration, so the FLL takes the gains of its order one integrator up. A code
// coefficient of g 2^41 / (N slope) does the same for the code, with the
// discriminator's slope per chip.
function automatic void design_coefs(spt_chan ch, int unsigned base, loop_bw_t b, real slope);
  real t, carrier, code;
  real p1, p2, p3, f1, f2, f3, d1, d2, d3;
  t = ch.integ_samples / SAMPLE_RATE;
  carrier = 1099511627776.0 / ch.integ_samples;
  code = 2.0 * carrier / slope;
  loop_gains(b.pll_order, b.pll_bw, t, p1, p2, p3);
  loop_gains(b.fll_order, b.fll_bw, t, f1, f2, f3);
  loop_gains(b.dll_order, b.dll_bw, t, d1, d2, d3);
  ch.cfg[base + COEF_DLL_K1] = coef_word(d1 * code);
  ch.cfg[base + COEF_DLL_K2] = coef_word(d2 * code);
  ch.cfg[base + COEF_PLL_K1] = coef_word(p1 * carrier);
  ch.cfg[base + COEF_PLL_K2] = coef_word(p2 * carrier);
  ch.cfg[base + COEF_PLL_K3] = coef_word(p3 * carrier);
  ch.cfg[base + COEF_FLL_K1] = coef_word(f1 * carrier);
  ch.cfg[base + COEF_FLL_K2] = coef_word(f2 * carrier);
endfunction

function automatic string coef_str(spt_chan ch, int unsigned base);
  string s;
  string names[7];
  names = '{"DLL_K1", "DLL_K2", "PLL_K1", "PLL_K2", "PLL_K3", "FLL_K1", "FLL_K2"};
  s = "";
  foreach (names[k])
    s = {s, $sformatf(" %s %0d<<%0d", names[k], ch.cfg[base + k][15:0], ch.cfg[base + k][20:16])};
  return s;
endfunction

// Monitor settings the specification recommends for integrations of 1 ms; the
// sine-BOC fields are ignored for BPSK-R
function automatic void recommended_monitor(spt_chan ch);
  ch.set_recommended_monitor();
endfunction
