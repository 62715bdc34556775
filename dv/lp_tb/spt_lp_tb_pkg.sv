// Loop processor testbench classes

package spt_lp_tb_pkg;
  import spt_pkg::*;
  import spt_lp_model_pkg::*;

  localparam int MAX_ENGINES = 8;
  localparam int MAX_CHANNELS = 64;
  localparam int MAX_MESSAGES = 40;
  localparam longint unsigned SAMPLE_MASK = (64'd1 << SAMPLE_TAG_W) - 1;

  localparam real SAMPLE_RATE = 38.4e6;
  localparam real TWO_32 = 4294967296.0;
  localparam real PI = 3.14159265358979;
  localparam real CARRIER_HZ = 1575.42e6;
  localparam real CHIP_HZ = 1.023e6;
  localparam real L5_HZ = 1176.45e6;
  localparam real E5B_HZ = 1207.14e6;
  localparam real CHIP_10_HZ = 10.23e6;
  localparam real TABLE_GAIN = 6.45;
  localparam real TABLE_POWER = 42.0;
  localparam real ACC_LIMIT = 134217727.0;

  // Gaussian draw from two uniform draws
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / (TWO_32 + 1.0);
    u2 = real'($urandom) / TWO_32;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom) / TWO_32;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic real triangle(real offset);
    real a;
    a = offset < 0.0 ? -offset : offset;
    return a >= 1.0 ? 0.0 : 1.0 - a;
  endfunction

  function automatic logic signed [ACC_W-1:0] to_acc(real value);
    if (value > ACC_LIMIT) return ACC_W'(134217727);
    if (value < -ACC_LIMIT - 1.0) return ACC_W'(-134217728);
    return ACC_W'($rtoi(value));
  endfunction

  function automatic logic [20:0] coef(int mant, int shift);
    return {5'(shift), 16'(mant)};
  endfunction

  // AID.SCALE of a chip rate on a carrier, code rate per carrier rate times 2^24
  function automatic logic [23:0] aiding_scale(real chip_hz, real carrier_hz);
    return 24'($rtoi(chip_hz / carrier_hz * 16777216.0 + 0.5));
  endfunction

  // Aiding words of real signals, and now and then any word (bits 31:24 are not used)
  function automatic logic [31:0] draw_aid_word();
    case ($urandom_range(0, 9))
      0, 1, 2: return {8'h0, aiding_scale(CHIP_HZ, CARRIER_HZ)};
      3, 4, 5: return {8'h0, aiding_scale(CHIP_10_HZ, L5_HZ)};
      6: return {8'h0, aiding_scale(CHIP_10_HZ, E5B_HZ)};
      7: return {8'($urandom), aiding_scale(CHIP_10_HZ, L5_HZ)};
      8: return {8'h0, 24'($urandom_range(65536, 24'hFF_FFFF))};
      default: return $urandom;
    endcase
  endfunction

  // Loop settings of one configuration bank
  class lp_bank_cfg;
    bit          pilot;
    logic [31:0] mode_word;
    logic [31:0] code_word;
    logic [31:0] integ_word;
    logic [31:0] spacing;
    logic [31:0] code_nominal;
    logic [31:0] aid_word;
    logic [31:0] kappa_word;
    logic [7:0]  sig_thr;
    logic [3:0]  avg_shift;
    logic [3:0]  slip_shift;
    logic [7:0]  lock_on;
    logic [7:0]  lock_off;
    logic [15:0] pli_thr;
    logic [31:0] mon1_upper;
    logic [31:0] track[NUM_COEF];
    logic [31:0] wide[NUM_COEF];

    // Monitor window: sine-BOC tests, slips and recovery
    logic [7:0]  energy_thr;
    logic [7:0]  wd_thr;
    logic [7:0]  wd_limit;
    logic [7:0]  slip_thr;
    logic [15:0] rec_step;
    logic [7:0]  rec_count;
    logic [3:0]  dwell;
    logic [3:0]  max_fail;
    logic [7:0]  wait_dumps;
    logic [7:0]  lock_hold;
    logic [7:0]  ramp_hold;
    logic [7:0]  cn0_floor;

    // Noise-bandwidth factor, 4096 for the white correlator noise of the stimulus
    logic [15:0] nbw;
    logic [15:0] mon3_upper;

    // Draw a bank: mostly loop gains a receiver would use, sometimes any value
    function void draw(bit extreme);
      real gain;
      pilot = chance(40);
      mode_word = {24'h0, 4'h0, 2'b00, pilot, 1'b0};
      if (chance(20)) mode_word[31:8] = 24'($urandom);
      code_word = {2'b00, 14'd1023, 2'b00, 14'd1023};
      integ_word = {4'h0, 12'd0, 8'd1, 8'($urandom_range(1, 20))};
      spacing = 32'h8000_0000 >> $urandom_range(0, 3);
      spacing[31] = 1'b0;
      code_nominal = 32'($rtoi(CHIP_HZ / SAMPLE_RATE * TWO_32)) + 32'($urandom_range(0, 2000)) - 32'd1000;
      aid_word = draw_aid_word();
      kappa_word = $urandom & 32'h00FF_FFFF;
      sig_thr = 8'($urandom_range(20, 64));
      avg_shift = 4'($urandom_range(0, 6));
      lock_on = 8'($urandom_range(1, 6));
      lock_off = 8'($urandom_range(1, 6));
      pli_thr = 16'($urandom_range(1000, 12000));
      mon1_upper = chance(20) ? ($urandom & 32'hFFFF_0000) : 32'h0;

      // BPSK-R uses only the slip threshold of the monitor window; 255 never flags
      {energy_thr, wd_thr, wd_limit} = 24'($urandom);
      slip_thr = 8'd255;
      {rec_step, rec_count, dwell, max_fail} = $urandom;
      {wait_dumps, lock_hold, ramp_hold} = 24'($urandom);

      // Fields of sine-BOC only, which BPSK-R ignores, and the slip average
      cn0_floor = chance(30) ? 8'($urandom) : 8'd0;
      slip_shift = 4'($urandom);
      nbw = 16'd4096;
      mon3_upper = 16'h0;
      if (extreme) begin
        // Any factor, to exercise the full width of the noise-floor product
        if (chance(50)) nbw = 16'($urandom);
        if (chance(20)) mon3_upper = 16'($urandom);
        sig_thr = 8'($urandom);
        avg_shift = 4'($urandom);
        lock_on = 8'($urandom_range(1, 255));
        lock_off = 8'($urandom_range(1, 255));
        if (chance(50)) begin
          lock_on = 8'($urandom_range(1, 3));
          lock_off = 8'($urandom_range(1, 3));
        end
        pli_thr = 16'($urandom);
        aid_word = $urandom;
        for (int k = 0; k < NUM_COEF; k++) begin
          track[k] = {11'($urandom), coef($urandom_range(0, 65535), $urandom_range(0, 31))};
          wide[k] = {11'($urandom), coef($urandom_range(0, 65535), $urandom_range(0, 31))};
        end
      end else begin
        gain = uniform(0.5, 2.0);
        wide = '{32'(coef($rtoi(22370 * gain), 8)), 32'(coef($rtoi(17896 * gain), 4)),
                 32'(coef($rtoi(27962 * gain), 8)), 32'(coef($rtoi(27737 * gain), 5)),
                 32'(coef($urandom_range(0, 300), 0)), 32'(coef($rtoi(16777 * gain), 9)),
                 32'(coef($urandom_range(0, 2000), 0))};
        track = '{32'(coef($rtoi(22370 * gain), 7)), 32'(coef($rtoi(17896 * gain), 3)),
                  32'(coef($rtoi(22370 * gain), 8)), 32'(coef($rtoi(17896 * gain), 3)),
                  32'(coef($urandom_range(0, 100), 0)), 32'(coef(0, 0)), 32'(coef(0, 0))};
        if (chance(30)) track[COEF_PLL_K1] = 32'(coef($urandom_range(32768, 65535), 7));
      end
    endfunction

    // Word w of the bank, as written to the loop processor
    function logic [31:0] word(int w);
      case (w)
        CH_MODE / 4: return mode_word;
        CH_CODE / 4: return code_word;
        CH_INTEG / 4: return integ_word;
        CH_SPACING / 4: return spacing;
        CH_CODE_NOMINAL / 4: return code_nominal;
        CH_AID / 4: return aid_word;
        CH_KAPPA / 4: return kappa_word;
        CH_MON0 / 4: return {lock_off, lock_on, slip_shift, avg_shift, sig_thr};
        CH_MON1 / 4: return mon1_upper | {16'h0, pli_thr};
        CFG_WORDS + MON_MON2 / 4: return {slip_thr, wd_limit, wd_thr, energy_thr};
        CFG_WORDS + MON_REC0 / 4: return {max_fail, dwell, rec_count, rec_step};
        CFG_WORDS + MON_REC1 / 4: return {cn0_floor, ramp_hold, lock_hold, wait_dumps};
        LPW_MON3: return {mon3_upper, nbw};
        default: begin
          if (w >= CH_COEF_TRACK / 4 && w < CH_COEF_TRACK / 4 + NUM_COEF)
            return track[w - CH_COEF_TRACK / 4];
          if (w >= CH_COEF_WIDE / 4 && w < CH_COEF_WIDE / 4 + NUM_COEF)
            return wide[w - CH_COEF_WIDE / 4];
          return 32'h0;
        end
      endcase
    endfunction
  endclass

  // Signal and timeline of one channel
  class lp_chan_stim;
    int          channel;
    logic [7:0]  tag;
    bit          running;
    logic [3:0]  gen;
    lp_bank_cfg  bank[2];

    longint unsigned last_sample;
    longint unsigned last_dump;
    bit          started;
    int          nsamp_nominal;

    real         cn0_dbhz;
    real         input_power;
    real         half_spacing;
    real         code_error;
    real         phase_error;
    real         freq_error;
    int          data_sign;
    int          sat_percent;
    int          edge_percent;

    logic [31:0]        code_rate;
    logic signed [31:0] carrier_rate;

    function new(int channel);
      this.channel = channel;
      tag = 8'd0;
      running = 1'b0;
      gen = 4'd0;
      bank[0] = new();
      bank[1] = new();
      bank[0].draw(1'b0);
      bank[1].draw(1'b0);
      last_sample = 64'($urandom) << 9;
      started = 1'b0;
      draw_signal();
    endfunction

    function void draw_signal();
      real doppler;
      cn0_dbhz = uniform(25.0, 55.0);
      input_power = uniform(40.0, 100.0);
      half_spacing = 0.5 / real'(1 << $urandom_range(0, 3));
      code_error = uniform(-0.7, 0.7);
      phase_error = uniform(-0.5, 0.5);
      freq_error = uniform(-50.0, 50.0) / SAMPLE_RATE;
      data_sign = 1;
      sat_percent = 3;
      edge_percent = 3;
      case ($urandom_range(0, 3))
        0: nsamp_nominal = $urandom_range(1024, 4096);
        1: nsamp_nominal = $urandom_range(4096, 40000);
        2: nsamp_nominal = 38400 * $urandom_range(1, 4);
        default: nsamp_nominal = $urandom_range(40000, 768000);
      endcase
      doppler = uniform(-5000.0, 5000.0);
      carrier_rate = 32'($rtoi(doppler / SAMPLE_RATE * TWO_32));
      code_rate = 32'($rtoi((CHIP_HZ + doppler / 1540.0) / SAMPLE_RATE * TWO_32));
    endfunction

    // Take the rates of an update, as the engine would after the apply block
    function void follow(nco_upd_t upd);
      code_rate = upd.code_rate;
      carrier_rate = upd.carrier_rate;
    endfunction

    // Let the open-loop errors wander between dumps
    function void wander();
      code_error += uniform(-0.05, 0.05);
      if (code_error > 0.9) code_error = 0.9;
      if (code_error < -0.9) code_error = -0.9;
      phase_error += freq_error * real'(nsamp_nominal) + uniform(-0.05, 0.05);
      phase_error -= $floor(phase_error + 0.5);
      if (chance(10)) data_sign = -data_sign;
    endfunction

    // Complex correlation of one replica: signal at an offset plus noise
    function cacc_t correlate(int nsamp, real offset, real noise_sd, real amplitude);
      real re;
      real im;
      real gain;
      gain = amplitude * triangle(offset) * real'(data_sign);
      re = gain * $cos(2.0 * PI * phase_error) + noise_sd * gauss();
      im = gain * $sin(2.0 * PI * phase_error) + noise_sd * gauss();
      return '{re: to_acc(re), im: to_acc(im)};
    endfunction

    function int draw_nsamp();
      int n;
      n = nsamp_nominal + $urandom_range(0, 64) - 32;
      if (!started) n = $urandom_range(1024, nsamp_nominal);
      if (n < 1024) n = 1024;
      if (n > 24'hFF_FFFF) n = 24'hFF_FFFF;
      return n;
    endfunction

    // Next dump; its epoch sample is nsamp after the previous dump
    function dump_rec_t make_dump(int nsamp);
      dump_rec_t rec;
      real noise_sd;
      real amplitude;
      real signal;
      longint unsigned sample;
      sample = last_dump + longint'(nsamp);
      if (!started || sample <= last_sample) sample = last_sample + longint'(nsamp);
      started = 1'b1;
      last_dump = sample;
      last_sample = sample;

      noise_sd = $sqrt(real'(nsamp) * input_power / 2.0 * TABLE_POWER);
      signal = $sqrt($pow(10.0, cn0_dbhz / 10.0) * input_power / SAMPLE_RATE);
      amplitude = real'(nsamp) * signal * TABLE_GAIN;

      rec = '0;
      rec.kind = REC_DUMP;
      rec.channel = CHANNEL_W'(channel);
      rec.session = tag;
      rec.gen = gen;
      rec.sample = SAMPLE_TAG_W'(sample);
      rec.code_rate = code_rate;
      rec.carrier_rate = carrier_rate;
      rec.acc[CORR_E1] = correlate(nsamp, half_spacing - code_error, noise_sd, amplitude);
      rec.acc[CORR_L1] = correlate(nsamp, half_spacing + code_error, noise_sd, amplitude);
      rec.acc[CORR_P] = correlate(nsamp, -code_error, noise_sd, amplitude);
      rec.acc[CORR_VE] = correlate(nsamp, 0.5 - code_error, noise_sd, amplitude);
      rec.acc[CORR_VL] = correlate(nsamp, 0.5 + code_error, noise_sd, amplitude);
      rec.nsamp = NSAMP_W'(nsamp);
      rec.power_ref = POWER_W'($rtoi(512.0 * 256.0 * input_power * uniform(0.97, 1.03)));

      // Saturate now and then
      if (chance(sat_percent)) begin
        rec.sat = NUM_CORR'($urandom_range(1, 127));
        for (int k = 0; k < NUM_CORR; k++) begin
          if (rec.sat[k]) begin
            rec.acc[k].re = chance(50) ? ACC_W'(134217727) : ACC_W'(-134217728);
            if (chance(50)) rec.acc[k].im = chance(50) ? ACC_W'(134217727) : ACC_W'(-134217728);
          end
        end
      end

      // Edge values of the discriminators and the monitor
      if (chance(edge_percent)) begin
        case ($urandom_range(0, 5))
          0: begin
            rec.acc[CORR_E1] = '0;
            rec.acc[CORR_L1] = '0;
          end
          1: rec.acc[CORR_P] = '0;
          2: rec.acc[CORR_P] = '{re: ACC_W'(-134217728), im: ACC_W'(-134217728)};
          3: rec.acc[CORR_E1] = '{re: ACC_W'($urandom), im: ACC_W'($urandom)};
          4: rec.power_ref = POWER_W'($urandom);
          default: rec.power_ref = '0;
        endcase
      end
      wander();
      return rec;
    endfunction

    // Marker between the last record and the next dump
    function dump_rec_t make_marker(longint unsigned sample);
      dump_rec_t rec;
      if (sample < last_sample) sample = last_sample;
      last_sample = sample;
      rec = '0;
      rec.kind = REC_MARKER;
      rec.channel = CHANNEL_W'(channel);
      rec.session = tag;
      rec.gen = gen;
      rec.sample = SAMPLE_TAG_W'(sample);
      rec.code_rate = code_rate;
      rec.carrier_rate = carrier_rate;
      rec.code_chip = CODE_CHIP_W'($urandom_range(0, 10229));
      rec.code_frac = $urandom;
      rec.carrier_phase = $urandom;
      rec.carrier_cycles = $urandom;
      rec.sec_index = SEC_INDEX_W'($urandom);
      rec.corr_count = $urandom;
      return rec;
    endfunction

    // Marker somewhere before the next nominal dump
    function dump_rec_t make_marker_ahead();
      return make_marker(last_sample + longint'($urandom_range(0, nsamp_nominal - 1)));
    endfunction
  endclass

  // Driver queues, model and scoreboard of one loop processor
  class lp_env;
    spt_lp_model  model;
    lp_chan_stim  chan[MAX_CHANNELS];
    int           num_engines;
    int           num_channels;
    longint       cycle;

    // Engine streams, the record on each bus and its bank
    dump_rec_t    stream[MAX_ENGINES][$];
    bit           presented[MAX_ENGINES];
    dump_rec_t    presented_rec[MAX_ENGINES];
    longint       presented_at[MAX_ENGINES];
    int           bubble_percent;

    // Configuration and session events waiting for the bus
    logic [31:0]  cfg_data_q[$];
    int           cfg_channel_q[$];
    bit           cfg_bank_q[$];
    int           cfg_word_q[$];
    int           sess_channel_q[$];
    logic [7:0]   sess_tag_q[$];
    bit           sess_running_q[$];
    logic [3:0]   sess_gen_q[$];
    int           pending_cfg[MAX_CHANNELS][2];
    int           pending_sess[MAX_CHANNELS];
    longint       hold_until[MAX_CHANNELS][2];
    longint       last_accept[MAX_CHANNELS][2];
    longint       last_dump_accept[MAX_CHANNELS];
    int           guard_cycles;
    int           hold_cycles;
    int           min_dump_gap;

    // Expected outputs per channel, with the cycle of acceptance
    nco_upd_t     exp_upd[MAX_CHANNELS][$];
    longint       exp_upd_at[MAX_CHANNELS][$];
    lp_status_t   exp_stat[MAX_CHANNELS][$];
    longint       exp_stat_at[MAX_CHANNELS][$];
    meas_rec_t    exp_rec[MAX_CHANNELS][$];
    longint       exp_rec_at[MAX_CHANNELS][$];

    // A session event may drop a record transferred less than race_cycles before it. Such a
    // record's outputs are optional, and flags that its loss would move are not compared.
    int           race_cycles;
    bit           exp_upd_opt[MAX_CHANNELS][$];
    bit           exp_stat_opt[MAX_CHANNELS][$];
    bit           exp_rec_opt[MAX_CHANNELS][$];
    logic [15:0]  exp_rec_loose[MAX_CHANNELS][$];
    bit           loose_kappa[MAX_CHANNELS];
    bit           loose_slip[MAX_CHANNELS];
    logic [15:0]  marker_loose[string];
    int           optional_dropped;
    int           optional_kept;

    // Observed outputs for tests that look at them
    nco_upd_t     seen_upd[MAX_CHANNELS][$];
    lp_status_t   seen_stat[MAX_CHANNELS][$];
    meas_rec_t    seen_rec[MAX_CHANNELS][$];
    bit           keep_seen;
    bit           follow_updates;

    // When markers were taken and session events driven
    longint       marker_taken_at[string];
    longint       session_at[MAX_CHANNELS][$];
    bit           stop_on_failure;
    int           trace_channel;
    bit           verbose;

    // Counts, and statistical targets missed
    int           errors;
    int           messages;
    string        misses[$];
    int           accepted;
    int           dropped;
    int           dumps_checked;
    int           stats_checked;
    int           records_checked;
    longint       first_present;
    longint       first_accept;
    longint       last_accept_any;
    longint       last_output;
    longint       max_latency;
    int           stall_run;
    int           max_interval;
    int           interval_violations;
    int           interval_limit;
    int           latency_limit;
    int           accepts_per_engine[MAX_ENGINES];
    longint       accepted_cycles[$];

    function new(int num_engines);
      this.num_engines = num_engines;
      num_channels = num_engines * CHANNELS_PER_ENGINE;
      model = new(MAX_CHANNELS);
      // A new session clears the monitor unless a diagnostic plusarg keeps it
      model.session_clears_monitor = !$test$plusargs("session_keeps_monitor");
      model.session_clears_saturation = !$test$plusargs("session_keeps_saturation");
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        chan[c] = new(c);
        loose_kappa[c] = 1'b0;
        loose_slip[c] = 1'b0;
        pending_sess[c] = 0;
        last_dump_accept[c] = -1000000;
        for (int b = 0; b < 2; b++) begin
          pending_cfg[c][b] = 0;
          hold_until[c][b] = 0;
          last_accept[c][b] = -1000000;
        end
      end
      for (int e = 0; e < MAX_ENGINES; e++) begin
        presented[e] = 1'b0;
        accepts_per_engine[e] = 0;
      end
      cycle = 0;
      bubble_percent = 0;
      guard_cycles = 2500;
      hold_cycles = 8;
      race_cycles = 400;
      optional_dropped = 0;
      optional_kept = 0;
      min_dump_gap = 512;
      keep_seen = 1'b0;
      follow_updates = 1'b1;
      stop_on_failure = 1'b1;
      if (!$value$plusargs("trace_channel=%d", trace_channel)) trace_channel = -1;
      verbose = $test$plusargs("verbose");
      first_present = -1;
      errors = 0;
      messages = 0;
      misses.delete();
      accepted = 0;
      dropped = 0;
      dumps_checked = 0;
      stats_checked = 0;
      records_checked = 0;
      first_accept = -1;
      last_accept_any = -1;
      last_output = 0;
      max_latency = 0;
      stall_run = 0;
      max_interval = 0;
      interval_violations = 0;
      if (!$value$plusargs("interval_limit=%d", interval_limit)) interval_limit = 16;
      latency_limit = 0;
    endfunction

    function void error(string text);
      errors++;
      if (messages < MAX_MESSAGES) $display("[%0d] MISMATCH %s", cycle, text);
      else if (messages == MAX_MESSAGES) $display("[%0d] further mismatches not shown", cycle);
      messages++;
    endfunction

    // Record a statistical target that the run missed; a mismatch still takes precedence at the end
    function void miss(string text);
      misses.push_back(text);
      $display("[%0d] MISSED %s", cycle, text);
    endfunction

    // Queue stimulus
    function void push(dump_rec_t rec);
      stream[int'(rec.channel) / CHANNELS_PER_ENGINE].push_back(rec);
    endfunction

    function void queue_cfg(int channel, bit bank, int word, logic [31:0] data);
      cfg_channel_q.push_back(channel);
      cfg_bank_q.push_back(bank);
      cfg_word_q.push_back(word);
      cfg_data_q.push_back(data);
      pending_cfg[channel][bank]++;
    endfunction

    function void queue_bank(int channel, bit bank);
      for (int w = 0; w < LP_CFG_WORDS; w++)
        queue_cfg(channel, bank, w, chan[channel].bank[bank].word(w));
    endfunction

    // Records the model released outside a record of their own channel's stream
    function void take_released();
      meas_rec_t mrec;
      while (model.released.size() != 0) begin
        mrec = model.released.pop_front();
        push_rec(mrec);
      end
    endfunction

    // Expected record, optional when its marker was taken just before a session event now
    function void push_rec(meas_rec_t mrec, logic [15:0] loose = '0);
      int c;
      string key;
      c = int'(mrec.channel);
      key = $sformatf("%0d:%h", c, mrec.sample);
      if (marker_loose.exists(key)) loose |= marker_loose[key];
      exp_rec[c].push_back(mrec);
      exp_rec_at[c].push_back(cycle);
      exp_rec_opt[c].push_back(1'b0);
      exp_rec_loose[c].push_back(loose);
    endfunction

    function bit marker_in_race(int c, logic [SAMPLE_TAG_W-1:0] sample);
      string key;
      key = $sformatf("%0d:%h", c, sample);
      return marker_taken_at.exists(key) && cycle - marker_taken_at[key] < longint'(race_cycles);
    endfunction

    // Mark what a session event driven now may drop: outputs of dumps and markers taken less than
    // race_cycles ago and not yet out. Records that such a loss would change lose their flags.
    // Gives whether a dump may be dropped.
    function bit mark_race(int c);
      bit dump_in_race;
      dump_in_race = 1'b0;
      foreach (exp_upd[c][i]) begin
        if (cycle - exp_upd_at[c][i] < longint'(race_cycles)) begin
          exp_upd_opt[c][i] = 1'b1;
          dump_in_race = 1'b1;
        end
      end
      foreach (exp_stat[c][i])
        if (cycle - exp_stat_at[c][i] < longint'(race_cycles)) exp_stat_opt[c][i] = 1'b1;
      foreach (exp_rec[c][i]) begin
        if (marker_in_race(c, exp_rec[c][i].sample)) exp_rec_opt[c][i] = 1'b1;
        if (cycle - exp_rec_at[c][i] < longint'(race_cycles)) begin
          exp_rec_loose[c][i][FLAG_CODE_LOCK] = 1'b1;
          exp_rec_loose[c][i][FLAG_SIDE_PEAK] = 1'b1;
          exp_rec_loose[c][i][FLAG_CYCLE_SLIP] = 1'b1;
        end
      end
      return dump_in_race;
    endfunction

    function void queue_session(int channel, logic [7:0] tag, bit running, logic [3:0] gen);
      sess_channel_q.push_back(channel);
      sess_tag_q.push_back(tag);
      sess_running_q.push_back(running);
      sess_gen_q.push_back(gen);
      pending_sess[channel]++;
      chan[channel].tag = tag;
      chan[channel].running = running;
      chan[channel].gen = gen;
    endfunction

    // Start a new session of a channel under its current generation
    function void start(int channel);
      queue_session(channel, chan[channel].tag + 8'd1, 1'b1, chan[channel].gen);
    endfunction

    function void stop(int channel);
      queue_session(channel, chan[channel].tag + 8'd1, 1'b0, chan[channel].gen);
    endfunction

    // A channel's bank is busy while one of its records is on a bus or was taken lately
    function bit bank_busy(int channel, bit bank);
      for (int e = 0; e < num_engines; e++)
        if (presented[e] && int'(presented_rec[e].channel) == channel && presented_rec[e].gen[0] == bank)
          return 1'b1;
      return cycle - last_accept[channel][bank] < longint'(guard_cycles);
    endfunction

    // Next configuration word for the bus, applied to the model as it is driven
    function bit next_cfg(output int channel, output bit bank, output int word, output logic [31:0] data);
      if (cfg_channel_q.size() == 0) return 1'b0;
      if (bank_busy(cfg_channel_q[0], cfg_bank_q[0])) return 1'b0;
      channel = cfg_channel_q.pop_front();
      bank = cfg_bank_q.pop_front();
      word = cfg_word_q.pop_front();
      data = cfg_data_q.pop_front();
      pending_cfg[channel][bank]--;
      hold_until[channel][bank] = cycle + hold_cycles;
      model.cfg_write(channel, bank, word, data);
      return 1'b1;
    endfunction

    function bit next_session(output int channel, output logic [7:0] tag, output bit running,
                              output logic [3:0] gen);
      int c;
      bit race;
      meas_rec_t mrec;
      logic [15:0] loose;
      if (sess_channel_q.size() == 0) return 1'b0;
      c = sess_channel_q[0];
      if (bank_busy(c, 1'b0) || bank_busy(c, 1'b1)) return 1'b0;
      channel = sess_channel_q.pop_front();
      tag = sess_tag_q.pop_front();
      running = sess_running_q.pop_front();
      gen = sess_gen_q.pop_front();
      pending_sess[channel]--;
      hold_until[channel][0] = cycle + hold_cycles;
      hold_until[channel][1] = cycle + hold_cycles;
      race = race_cycles > 0 && mark_race(channel);
      if (race) begin
        loose_kappa[channel] = 1'b1;
        loose_slip[channel] = 1'b1;
      end
      model.session(channel, tag, running, gen);
      session_at[channel].push_back(cycle);
      if (verbose)
        $display("[%0d] session event of channel %0d: tag %0d running %0b gen %0d, %0d cycles after its last record",
                 cycle, channel, tag, running, gen, cycle - (last_accept[channel][0] > last_accept[channel][1]
                 ? last_accept[channel][0] : last_accept[channel][1]));

      // A released record's window flags depend on any dump the event may drop
      while (model.released.size() != 0) begin
        mrec = model.released.pop_front();
        loose = '0;
        if (race) begin
          loose[FLAG_CODE_LOCK] = 1'b1;
          loose[FLAG_SIDE_PEAK] = 1'b1;
          loose[FLAG_CYCLE_SLIP] = 1'b1;
        end
        push_rec(mrec, loose);
        if (marker_in_race(int'(mrec.channel), mrec.sample)) exp_rec_opt[mrec.channel][$] = 1'b1;
      end
      return 1'b1;
    endfunction

    // The head of an engine stream goes out once its channel's events are through
    function bit next_record(int engine, output dump_rec_t rec);
      int c;
      bit b;
      if (stream[engine].size() == 0) return 1'b0;
      rec = stream[engine][0];
      c = int'(rec.channel);
      b = rec.gen[0];
      if (pending_sess[c] != 0 || pending_cfg[c][b] != 0) return 1'b0;
      if (cycle < hold_until[c][b]) return 1'b0;
      if (rec.kind == REC_DUMP && cycle - last_dump_accept[c] < longint'(min_dump_gap)) return 1'b0;
      if (bubble_percent != 0 && chance(bubble_percent)) return 1'b0;
      void'(stream[engine].pop_front());
      presented[engine] = 1'b1;
      presented_rec[engine] = rec;
      presented_at[engine] = cycle;
      if (first_present < 0) first_present = cycle;
      return 1'b1;
    endfunction

    // A record taken by the loop processor: run the model, note what must come out
    function void on_accept(int engine, dump_rec_t rec);
      bit has_upd;
      bit has_stat;
      bit has_rec;
      nco_upd_t upd;
      lp_status_t stat;
      meas_rec_t mrec;
      int c;
      c = int'(rec.channel);
      presented[engine] = 1'b0;
      accepted++;
      accepts_per_engine[engine]++;
      if (keep_seen) accepted_cycles.push_back(cycle);
      if (first_accept < 0) first_accept = cycle;
      last_accept_any = cycle;
      last_accept[c][rec.gen[0]] = cycle;
      if (rec.kind == REC_DUMP) last_dump_accept[c] = cycle;
      else marker_taken_at[$sformatf("%0d:%h", c, rec.sample)] = cycle;

      // Kappa carried into a new session and the slip bit may come from a dropped dump
      if (model.accepts(rec)) begin
        if (rec.kind == REC_DUMP) begin
          loose_kappa[c] = 1'b0;
        end else begin
          if (loose_kappa[c] || loose_slip[c])
            marker_loose[$sformatf("%0d:%h", c, rec.sample)] = {loose_kappa[c] ? 8'hFF : 8'h00, 4'h0,
                                                                loose_slip[c], 3'b000};
          loose_slip[c] = 1'b0;
        end
      end
      model.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      if (c == trace_channel && has_upd)
        $display("[%0d] channel %0d sample %h: %s", cycle, c, rec.sample, model.trace_string());
      if (verbose)
        $display("[%0d] engine %0d takes %s of channel %0d session %0d gen %0d sample %h: %s", cycle,
                 engine, rec.kind == REC_DUMP ? "dump" : "marker", c, rec.session, rec.gen,
                 rec.sample, has_stat ? $sformatf("cn0 %0d lock %0b%0b", stat.cn0,
                 stat.code_lock, stat.carrier_lock) : has_rec ? $sformatf("record cn0 %0d flags %h",
                 mrec.cn0, mrec.flags) : "dropped");
      if (!(has_upd || has_stat || has_rec) && !(rec.kind == REC_MARKER && model.accepts(rec))) begin
        dropped++;
        if (verbose)
          $display("[%0d] dropped %s of channel %0d session %0d (current %0d, running %0b)", cycle,
                   rec.kind == REC_DUMP ? "dump" : "marker", c, rec.session, model.chan[c].tag,
                   model.chan[c].running);
      end
      if (has_upd) begin
        exp_upd[c].push_back(upd);
        exp_upd_at[c].push_back(cycle);
        exp_upd_opt[c].push_back(1'b0);
        if (follow_updates) chan[c].follow(upd);
      end
      if (has_stat) begin
        exp_stat[c].push_back(stat);
        exp_stat_at[c].push_back(cycle);
        exp_stat_opt[c].push_back(1'b0);
      end
      if (has_rec) push_rec(mrec);
      take_released();
      if (has_stat && stat.failed && stop_on_failure && chan[c].running) stop(c);
    endfunction

    // Acceptance rate: no 16 cycles in a row with a record waiting and none taken
    function void note_interval(bit pending, bit taken);
      if (taken) begin
        if (verbose && stall_run >= interval_limit) $display("[%0d] accept interval %0d", cycle, stall_run + 1);
        if (stall_run + 1 > max_interval) max_interval = stall_run + 1;
        stall_run = 0;
      end else if (pending) begin
        stall_run++;
        if (stall_run == interval_limit) begin
        interval_violations++;
        if (interval_violations <= 5)
          error($sformatf("no record accepted for %0d cycles while one was waiting", interval_limit));
        else
          errors++;
      end
      end else begin
        stall_run = 0;
      end
    endfunction

    function void note_latency(longint taken_at);
      if (cycle - taken_at > max_latency) max_latency = cycle - taken_at;
      if (latency_limit != 0 && cycle - taken_at > latency_limit)
        error($sformatf("output %0d cycles after the record that caused it", cycle - taken_at));
      last_output = cycle;
    endfunction

    function void check_upd(int engine, nco_upd_t upd);
      int c;
      nco_upd_t want;
      c = engine * CHANNELS_PER_ENGINE + int'(upd.slot);
      if (keep_seen) seen_upd[c].push_back(upd);
      while (exp_upd[c].size() != 0 && exp_upd_opt[c][0] && exp_upd[c][0] !== upd) begin
        void'(exp_upd[c].pop_front());
        void'(exp_upd_at[c].pop_front());
        void'(exp_upd_opt[c].pop_front());
        optional_dropped++;
      end
      if (exp_upd[c].size() == 0) begin
        error($sformatf("unexpected update on engine %0d slot %0d: session %0d apply %0d rate %h crate %0d",
                        engine, upd.slot, upd.session, upd.apply_block, upd.code_rate, upd.carrier_rate));
        return;
      end
      want = exp_upd[c].pop_front();
      note_latency(exp_upd_at[c].pop_front());
      if (exp_upd_opt[c].pop_front()) optional_kept++;
      dumps_checked++;
      if (upd !== want)
        error($sformatf({"update of channel %0d: session %0d/%0d apply %0d/%0d code rate %h/%h ",
                         "carrier rate %0d/%0d code step %0d/%0d (seen/expected)"},
                        c, upd.session, want.session, upd.apply_block, want.apply_block,
                        upd.code_rate, want.code_rate, upd.carrier_rate, want.carrier_rate,
                        upd.code_step, want.code_step));
    endfunction

    function void check_stat(lp_status_t stat);
      int c;
      lp_status_t want;
      c = int'(stat.channel);
      if (keep_seen) seen_stat[c].push_back(stat);
      while (exp_stat[c].size() != 0 && exp_stat_opt[c][0] && exp_stat[c][0] !== stat) begin
        void'(exp_stat[c].pop_front());
        void'(exp_stat_at[c].pop_front());
        void'(exp_stat_opt[c].pop_front());
      end
      if (exp_stat[c].size() == 0) begin
        error($sformatf("unexpected status of channel %0d: session %0d gen %0d cn0 %0d", c,
                        stat.session, stat.gen, stat.cn0));
        return;
      end
      want = exp_stat[c].pop_front();
      note_latency(exp_stat_at[c].pop_front());
      void'(exp_stat_opt[c].pop_front());
      stats_checked++;
      if (stat !== want)
        error($sformatf({"status of channel %0d: session %0d/%0d gen %0d/%0d code lock %0b/%0b ",
                         "carrier lock %0b/%0b side peak %0b/%0b recovery %0b/%0b failed %0b/%0b ",
                         "cn0 %0d/%0d (seen/expected)"},
                        c, stat.session, want.session, stat.gen, want.gen, stat.code_lock,
                        want.code_lock, stat.carrier_lock, want.carrier_lock, stat.side_peak,
                        want.side_peak, stat.recovery, want.recovery, stat.failed, want.failed,
                        stat.cn0, want.cn0));
    endfunction

    function void check_rec(meas_rec_t mrec);
      int c;
      meas_rec_t want;
      logic [15:0] loose;
      c = int'(mrec.channel);
      if (keep_seen) seen_rec[c].push_back(mrec);
      if (verbose)
        $display("[%0d] record out of channel %0d session %0d sample %h cn0 %0d flags %h", cycle, c,
                 mrec.session, mrec.sample, mrec.cn0, mrec.flags);
      while (exp_rec[c].size() != 0 && exp_rec_opt[c][0] && exp_rec[c][0].sample !== mrec.sample) begin
        void'(exp_rec[c].pop_front());
        void'(exp_rec_at[c].pop_front());
        void'(exp_rec_opt[c].pop_front());
        void'(exp_rec_loose[c].pop_front());
        optional_dropped++;
      end
      if (exp_rec[c].size() == 0) begin
        error($sformatf("unexpected record of channel %0d: session %0d sample %h", c, mrec.session,
                        mrec.sample));
        return;
      end
      want = exp_rec[c].pop_front();
      note_latency(exp_rec_at[c].pop_front());
      if (exp_rec_opt[c].pop_front()) optional_kept++;
      loose = exp_rec_loose[c].pop_front();
      want.flags = (want.flags & ~loose) | (mrec.flags & loose);
      records_checked++;
      if (mrec !== want)
        error($sformatf({"record of channel %0d: session %0d/%0d gen %0d/%0d sample %h/%h ",
                         "chip %0d/%0d frac %h/%h sec %0d/%0d phase %h/%h cycles %0d/%0d ",
                         "crate %0d/%0d rate %h/%h ccount %h/%h cn0 %0d/%0d flags %h/%h ",
                         "lock time %0d/%0d (seen/expected)"},
                        c, mrec.session, want.session, mrec.gen, want.gen, mrec.sample, want.sample,
                        mrec.code_chip, want.code_chip, mrec.code_frac, want.code_frac,
                        mrec.sec_index, want.sec_index, mrec.carrier_phase, want.carrier_phase,
                        mrec.carrier_cycles, want.carrier_cycles, mrec.carrier_rate,
                        want.carrier_rate, mrec.code_rate, want.code_rate, mrec.corr_count,
                        want.corr_count, mrec.cn0, want.cn0, mrec.flags, want.flags,
                        mrec.lock_time, want.lock_time));
    endfunction

    function int outstanding();
      int n;
      n = 0;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        foreach (exp_upd_opt[c][i]) n += int'(!exp_upd_opt[c][i]);
        foreach (exp_stat_opt[c][i]) n += int'(!exp_stat_opt[c][i]);
        foreach (exp_rec_opt[c][i]) n += int'(!exp_rec_opt[c][i]);
      end
      return n;
    endfunction

    // Report and forget outputs that never came; optional ones count as dropped
    function void flush_outstanding();
      int updates;
      int statuses;
      int records;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        updates = 0;
        statuses = 0;
        records = 0;
        foreach (exp_upd_opt[c][i]) updates += int'(!exp_upd_opt[c][i]);
        foreach (exp_stat_opt[c][i]) statuses += int'(!exp_stat_opt[c][i]);
        foreach (exp_rec_opt[c][i]) records += int'(!exp_rec_opt[c][i]);
        if (updates + statuses + records != 0)
          error($sformatf("channel %0d: %0d updates, %0d status and %0d records never came out", c,
                          updates, statuses, records));
        optional_dropped += exp_upd[c].size() - updates + exp_rec[c].size() - records;
        exp_upd[c].delete();
        exp_upd_at[c].delete();
        exp_upd_opt[c].delete();
        exp_stat[c].delete();
        exp_stat_at[c].delete();
        exp_stat_opt[c].delete();
        exp_rec[c].delete();
        exp_rec_at[c].delete();
        exp_rec_opt[c].delete();
        exp_rec_loose[c].delete();
      end
    endfunction

    function int queued();
      int n;
      n = cfg_channel_q.size() + sess_channel_q.size();
      for (int e = 0; e < MAX_ENGINES; e++) n += stream[e].size() + int'(presented[e]);
      return n;
    endfunction

    function int queued_records();
      int n;
      n = 0;
      for (int e = 0; e < MAX_ENGINES; e++) n += stream[e].size() + int'(presented[e]);
      return n;
    endfunction

    function string summary();
      return $sformatf({"accepted %0d (dropped %0d), updates %0d, status %0d, records %0d, ",
                        "worst accept interval %0d (%0d over limit), worst latency %0d, mismatches %0d%s"},
                       accepted, dropped, dumps_checked, stats_checked, records_checked,
                       max_interval, interval_violations, max_latency, errors,
                       optional_kept + optional_dropped == 0 ? ""
                       : $sformatf(", outputs of records near a session event: %0d kept, %0d dropped",
                                   optional_kept, optional_dropped));
    endfunction
  endclass

endpackage
