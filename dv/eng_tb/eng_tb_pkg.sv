// Engine testbench classes

package eng_tb_pkg;
  import spt_pkg::*;
  import spt_eng_model_pkg::*;

  localparam real SAMPLE_RATE = 38.4e6;
  localparam real CARRIER_FREQ = 1575.42e6;
  localparam real SCALE_32 = 4294967296.0;
  localparam real PI = 3.14159265358979;
  localparam int MIN_INTEG_SAMPLES = 1100;
  localparam int ALL_CODE_WORDS = 384;

  // Uniform integer in [lo, hi]
  function automatic longint rand_int(longint lo, longint hi);
    longint span;
    span = hi - lo + 1;
    if (span <= 1) return lo;
    return lo + longint'({$urandom, $urandom} % span);
  endfunction

  // Uniform real in [lo, hi)
  function automatic real rand_real(real lo, real hi);
    return lo + (hi - lo) * ($urandom / SCALE_32);
  endfunction

  // Unit normal deviate
  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom + 1.0) / (SCALE_32 + 1.0);
    u2 = $urandom / SCALE_32;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Floor of a real as a longint
  function automatic longint floor_int(real x);
    longint t;
    t = longint'(x);
    if (real'(t) > x) t--;
    return t;
  endfunction

  // One channel's configuration, code, handover state and signal
  class eng_chan_plan;
    int  slot;
    bit  boc;
    int  m;
    int  code_len;
    int  epoch_len;
    int  integ_epochs;
    int  sec_len;
    longint half_spacing;
    logic [31:0] code[ALL_CODE_WORDS];

    // Handover state
    longint phi, cyc, crate, chip, frac, rate, echip, ecount, sec;

    // Signal seen by this channel
    real amp;
    longint signal_start;

    function new(int slot);
      this.slot = slot;
      foreach (code[w]) code[w] = $urandom;
      boc = 0;
      m = 0;
      sec_len = 0;
      amp = 0.6;
    endfunction

    // Samples of one epoch at the handover code rate
    function real epoch_samples();
      return real'(epoch_len) * SCALE_32 / real'(rate);
    endfunction

    // Draw rates, lengths and a handover state.
    //   fast: 10.23 Mcps, else 1.023 Mcps; code_lo/hi: code length range;
    //   sec_hi: longest secondary code (0 for none); steps: integrations stay
    //   long enough when a code step crosses an epoch boundary backwards.
    function void draw(bit allow_boc, bit fast, int code_lo, int code_hi, int sec_lo, int sec_hi,
                       bit steps);
      real chip_rate, doppler;
      int epochs_per_code;
      real spe;

      // Rates
      chip_rate = fast ? 10.23e6 : 1.023e6;
      doppler = rand_real(-5000.0, 5000.0);
      crate = longint'(doppler / SAMPLE_RATE * SCALE_32);
      rate = longint'(chip_rate * (1.0 + doppler / CARRIER_FREQ) / SAMPLE_RATE * SCALE_32);

      // Code and epoch lengths, epochs of 150 to 1,100 samples where the code allows
      code_len = int'(rand_int(code_lo, code_hi));
      epochs_per_code = int'(real'(code_len) / (rand_real(150.0, 1100.0) * real'(rate) / SCALE_32) + 0.5);
      if (epochs_per_code < 1) epochs_per_code = 1;
      if (epochs_per_code > 255) epochs_per_code = 255;
      epoch_len = code_len / epochs_per_code;
      code_len = epoch_len * epochs_per_code;

      // Integration of at least MIN_INTEG_SAMPLES
      spe = epoch_samples();
      integ_epochs = int'(MIN_INTEG_SAMPLES / spe) + 1;
      if (steps && integ_epochs > 1) integ_epochs++;
      if (integ_epochs > 255) integ_epochs = 255;

      // Modulation and spacing
      boc = allow_boc && ($urandom_range(2) == 0);
      if (boc) begin
        m = 2 * int'(rand_int(1, 6));
        half_spacing = rand_int(64'h0400_0000, 64'h2000_0000);
      end else begin
        m = 0;
        half_spacing = rand_int(64'h0800_0000, 64'h7FFF_FFFF);
      end

      // Secondary code
      sec_len = (sec_hi > 0) ? int'(rand_int(sec_lo, sec_hi)) : 0;

      // Handover state
      phi = $urandom;
      cyc = longint'($signed($urandom));
      chip = rand_int(0, code_len - 1);
      frac = $urandom;
      echip = chip % epoch_len;
      ecount = rand_int(0, integ_epochs - 1);
      sec = (sec_len > 0) ? rand_int(0, sec_len - 1) : 0;
      amp = rand_real(0.2, 1.0);
    endfunction

    function eng_cfg_t cfg();
      eng_cfg_t c;
      c = '0;
      c.boc = boc;
      c.boc_m = 4'(m);
      c.code_len = CODE_CHIP_W'(code_len);
      c.epoch_len = CODE_CHIP_W'(epoch_len);
      c.integ_epochs = 8'(integ_epochs);
      c.sec_len = SEC_LEN_W'(sec_len);
      c.half_spacing = 32'(half_spacing);
      return c;
    endfunction

    function nco_state_t init();
      nco_state_t s;
      s = '0;
      s.carrier_phase = 32'(phi);
      s.carrier_cycles = 32'(cyc);
      s.carrier_rate = 32'(crate);
      s.code_chip = CODE_CHIP_W'(chip);
      s.code_frac = 32'(frac);
      s.code_rate = 32'(rate);
      s.epoch_chip = CODE_CHIP_W'(echip);
      s.epoch_count = 8'(ecount);
      s.sec_index = SEC_INDEX_W'(sec);
      return s;
    endfunction

    // Replica level of the signal at absolute sample n, and its carrier phase
    function void signal_at(longint n, output real level, output real cycles);
      real p;
      longint whole, period, j, k;
      p = real'(chip) + real'(frac) / SCALE_32 + real'(rate) / SCALE_32 * real'(n - signal_start);
      whole = floor_int(p);
      period = whole / code_len;
      if (whole < 0 && whole % code_len != 0) period--;
      j = whole - period * code_len;
      level = code[j >> 5][j & 31] ? -1.0 : 1.0;
      if (sec_len > 0) begin
        k = (sec + period) % sec_len;
        if (k < 0) k += sec_len;
        if (code[SEC_BASE_WORD + (k >> 5)][k & 31]) level = -level;
      end
      cycles = real'(phi) / SCALE_32 + real'(crate) / SCALE_32 * real'(n - signal_start);
    endfunction
  endclass

  // Input stream: the channels' signals plus noise, quantized to 4 bits
  class eng_signal;
    eng_chan_plan plans[$];
    real lsb;
    int  constant_byte;

    function new();
      lsb = 0.55;
      constant_byte = -1;
    endfunction

    function void add(eng_chan_plan plan);
      plans.push_back(plan);
    endfunction

    function void make_block(longint first, output logic [7:0] samples[BLOCK_SAMPLES]);
      if (constant_byte >= 0) begin
        foreach (samples[n]) samples[n] = 8'(constant_byte);
        return;
      end
      for (int n = 0; n < BLOCK_SAMPLES; n++) begin
        real xi, xq;
        longint vi, vq;
        xi = gauss();
        xq = gauss();
        foreach (plans[p]) begin
          real level, cycles;
          plans[p].signal_at(first + n, level, cycles);
          xi += plans[p].amp * level * $cos(2.0 * PI * cycles);
          xq += plans[p].amp * level * $sin(2.0 * PI * cycles);
        end
        vi = floor_int(xi / lsb);
        vq = floor_int(xq / lsb);
        if (vi > 7) vi = 7;
        if (vi < -8) vi = -8;
        if (vq > 7) vq = 7;
        if (vq < -8) vq = -8;
        samples[n] = {4'(vq), 4'(vi)};
      end
    endfunction
  endclass

  // One expected record
  class eng_exp_item;
    dump_rec_t rec;
    bit        optional;
    int        block;
  endclass

  // Rates in force from a block on, for the independent rate check
  typedef struct {
    int     block;
    longint code_rate;
    longint carrier_rate;
  } rate_step_t;

  // Record and event checks
  class eng_scoreboard;
    int unsigned engine_index;
    logic [BLOCK_TAG_W-1:0] tag0;
    eng_exp_item exp_q[CHANNELS_PER_ENGINE][$];
    eng_event_t  exp_events[$];
    eng_event_t  early_events[$];
    bit          host_stop_sent[CHANNELS_PER_ENGINE];

    int errors;
    int printed;
    int matched;
    int optional_dropped;
    int events_matched;
    int dumps[CHANNELS_PER_ENGINE];
    int markers[CHANNELS_PER_ENGINE];
    int dumps_at_first;
    int dumps_at_last;
    int markers_on_dump;
    longint max_latency;

    // Order of records
    longint last_key;
    bit     have_key;

    // Every-sample-once state, keyed by slot * 256 + session
    logic [SAMPLE_TAG_W-1:0] sess_start[int];
    logic [SAMPLE_TAG_W-1:0] last_epoch[int];
    rate_step_t              rate_log[int][$];

    // Hand-over times, and an overrun cut-off
    longint handover_at[int];
    int     overrun_block;
    longint overrun_cycle;

    // Previous record of each slot, for a marker on a dump sample
    dump_rec_t last_rec[CHANNELS_PER_ENGINE];
    bit        have_last[CHANNELS_PER_ENGINE];

    // Log of received records, for test-specific checks
    dump_rec_t got_log[CHANNELS_PER_ENGINE][$];

    function new(int unsigned engine_index, logic [BLOCK_TAG_W-1:0] tag0);
      this.engine_index = engine_index;
      this.tag0 = tag0;
      errors = 0;
      printed = 0;
      matched = 0;
      optional_dropped = 0;
      events_matched = 0;
      dumps_at_first = 0;
      dumps_at_last = 0;
      markers_on_dump = 0;
      max_latency = 0;
      have_key = 0;
      overrun_block = -1;
      foreach (dumps[s]) begin
        dumps[s] = 0;
        markers[s] = 0;
        host_stop_sent[s] = 0;
        have_last[s] = 0;
      end
    endfunction

    // Count and print one failure
    function void fail(string msg);
      errors++;
      if (printed < 60) $display("MISMATCH %s", msg);
      else if (printed == 60) $display("MISMATCH (further mismatches not printed)");
      printed++;
    endfunction

    function int block_of(logic [SAMPLE_TAG_W-1:0] sample);
      logic [BLOCK_TAG_W-1:0] diff;
      diff = sample[SAMPLE_TAG_W-1:OFFSET_W] - tag0;
      return int'(diff);
    endfunction

    function string where(dump_rec_t rec);
      return $sformatf("ch %0d %s sample %0h:%0d (block %0d)", rec.channel,
                       rec.kind == REC_DUMP ? "dump" : "marker",
                       rec.sample[SAMPLE_TAG_W-1:OFFSET_W], rec.sample[OFFSET_W-1:0],
                       block_of(rec.sample));
    endfunction

    // Field-by-field comparison, one line a field
    function void compare(dump_rec_t got, dump_rec_t exp);
      string at;
      at = where(exp);
      if (got.kind != exp.kind) fail($sformatf("%s field kind got %0d exp %0d", at, got.kind, exp.kind));
      if (got.channel != exp.channel) fail($sformatf("%s field channel got %0d exp %0d", at, got.channel, exp.channel));
      if (got.session != exp.session) fail($sformatf("%s field session got %0d exp %0d", at, got.session, exp.session));
      if (got.gen != exp.gen) fail($sformatf("%s field gen got %0d exp %0d", at, got.gen, exp.gen));
      if (got.sample != exp.sample) fail($sformatf("%s field sample got %0h exp %0h", at, got.sample, exp.sample));
      if (got.code_rate != exp.code_rate) fail($sformatf("%s field code_rate got %0h exp %0h", at, got.code_rate, exp.code_rate));
      if (got.carrier_rate != exp.carrier_rate) fail($sformatf("%s field carrier_rate got %0h exp %0h", at, got.carrier_rate, exp.carrier_rate));
      for (int j = 0; j < NUM_CORR; j++) begin
        corr_index_e idx;
        idx = corr_index_e'(j);
        if (got.acc[j].re != exp.acc[j].re)
          fail($sformatf("%s field acc[%s].re got %0d exp %0d", at, idx.name(), $signed(got.acc[j].re), $signed(exp.acc[j].re)));
        if (got.acc[j].im != exp.acc[j].im)
          fail($sformatf("%s field acc[%s].im got %0d exp %0d", at, idx.name(), $signed(got.acc[j].im), $signed(exp.acc[j].im)));
      end
      if (got.sat != exp.sat) fail($sformatf("%s field sat got %b exp %b", at, got.sat, exp.sat));
      if (got.nsamp != exp.nsamp) fail($sformatf("%s field nsamp got %0d exp %0d", at, got.nsamp, exp.nsamp));
      if (got.power_ref != exp.power_ref) fail($sformatf("%s field power_ref got %0d exp %0d", at, got.power_ref, exp.power_ref));
      if (got.code_chip != exp.code_chip) fail($sformatf("%s field code_chip got %0d exp %0d", at, got.code_chip, exp.code_chip));
      if (got.code_frac != exp.code_frac) fail($sformatf("%s field code_frac got %0h exp %0h", at, got.code_frac, exp.code_frac));
      if (got.carrier_phase != exp.carrier_phase) fail($sformatf("%s field carrier_phase got %0h exp %0h", at, got.carrier_phase, exp.carrier_phase));
      if (got.carrier_cycles != exp.carrier_cycles) fail($sformatf("%s field carrier_cycles got %0d exp %0d", at, got.carrier_cycles, exp.carrier_cycles));
      if (got.sec_index != exp.sec_index) fail($sformatf("%s field sec_index got %0d exp %0d", at, got.sec_index, exp.sec_index));
      if (got.corr_count != exp.corr_count) fail($sformatf("%s field corr_count got %0d exp %0d", at, got.corr_count, exp.corr_count));
    endfunction

    // Expected record of a handed-over block
    function void push(dump_rec_t rec, int block);
      eng_exp_item item;
      int slot;
      item = new();
      item.rec = rec;
      item.optional = 0;
      item.block = block;
      slot = int'(rec.channel) % CHANNELS_PER_ENGINE;
      exp_q[slot].push_back(item);
    endfunction

    // Records of a slot in a sample range may or may not come
    function void mark_optional(int slot, logic [SAMPLE_TAG_W-1:0] from, logic [SAMPLE_TAG_W-1:0] upto);
      for (int i = 0; i < exp_q[slot].size(); i++) begin
        logic [SAMPLE_TAG_W-1:0] d1, d2;
        d1 = exp_q[slot][i].rec.sample - from;
        d2 = upto - exp_q[slot][i].rec.sample;
        if (!d1[SAMPLE_TAG_W-1] && !d2[SAMPLE_TAG_W-1]) exp_q[slot][i].optional = 1;
      end
    endfunction

    // An overrun cuts the records of a block short
    function void overrun(int block, longint cycle);
      overrun_block = block;
      overrun_cycle = cycle;
      foreach (exp_q[s]) begin
        for (int i = 0; i < exp_q[s].size(); i++) begin
          if (exp_q[s][i].block <= block) exp_q[s][i].optional = 1;
        end
      end
    endfunction

    // Session start and rates at a START
    function void session_start(int slot, logic [SESSION_W-1:0] session, int block,
                                longint code_rate, longint carrier_rate);
      int key;
      rate_step_t step;
      key = slot * 256 + int'(session);
      sess_start[key] = {tag0 + 32'(block), 9'd0};
      last_epoch.delete(key);
      rate_log[key].delete();
      step.block = block;
      step.code_rate = code_rate & 64'hFFFF_FFFF;
      step.carrier_rate = carrier_rate & 64'hFFFF_FFFF;
      rate_log[key].push_back(step);
    endfunction

    // Rates of an update sent for a session, from its apply block on
    function void rates_from(int slot, logic [SESSION_W-1:0] session, int block,
                             longint code_rate, longint carrier_rate);
      int key;
      rate_step_t step;
      key = slot * 256 + int'(session);
      step.block = block;
      step.code_rate = code_rate & 64'hFFFF_FFFF;
      step.carrier_rate = carrier_rate & 64'hFFFF_FFFF;
      rate_log[key].push_back(step);
    endfunction

    // Checks that need no model: sample counts, rates in force, lateness
    function void check_independent(dump_rec_t got, int slot, longint cycle);
      int key;
      int block;
      logic [SAMPLE_TAG_W-1:0] distance;
      key = slot * 256 + int'(got.session);
      block = block_of(got.sample);

      if (sess_start.exists(key)) begin
        if (got.kind == REC_DUMP) begin
          distance = got.sample - (last_epoch.exists(key) ? last_epoch[key] : sess_start[key]);
          if (longint'(got.nsamp) != longint'(distance))
            fail($sformatf("%s every-sample-once: nsamp %0d, epoch distance %0d", where(got), got.nsamp, distance));
          last_epoch[key] = got.sample;
        end else begin
          distance = got.sample - sess_start[key];
          if (got.corr_count != 32'(distance))
            fail($sformatf("%s every-sample-once: ccount %0d, samples since start %0d", where(got), got.corr_count, distance));
        end
      end

      if (rate_log.exists(key) && rate_log[key].size() > 0) begin
        rate_step_t now;
        now = rate_log[key][0];
        for (int i = 0; i < rate_log[key].size(); i++) if (rate_log[key][i].block <= block) now = rate_log[key][i];
        if (longint'(got.code_rate) != now.code_rate || longint'(unsigned'(got.carrier_rate)) != now.carrier_rate)
          fail($sformatf("%s rates in force: got %0h/%0h, sent %0h/%0h from block %0d", where(got),
                         got.code_rate, got.carrier_rate, now.code_rate, now.carrier_rate, now.block));
      end

      if (handover_at.exists(block)) begin
        longint latency;
        latency = cycle - handover_at[block];
        if (latency > max_latency) max_latency = latency;
        if (latency > 2 * 5120) fail($sformatf("%s arrived %0d cycles after its hand-over", where(got), latency));
      end
      if (overrun_block >= 0 && block <= overrun_block && cycle > overrun_cycle + 64)
        fail($sformatf("%s arrived %0d cycles after the overrun", where(got), cycle - overrun_cycle));
    endfunction

    // One record accepted from the engine
    function void check_record(dump_rec_t got, longint cycle);
      int slot;
      longint key;
      longint offset;
      int block;

      if (got.channel / CHANNELS_PER_ENGINE != engine_index) begin
        fail($sformatf("record of channel %0d from engine %0d", got.channel, engine_index));
        return;
      end
      slot = int'(got.channel) % CHANNELS_PER_ENGINE;
      block = block_of(got.sample);
      offset = longint'(got.sample[OFFSET_W-1:0]);
      got_log[slot].push_back(got);

      // Slot order inside a block, sample order inside a slot, dump first
      key = (longint'(block) << 24) | (longint'(slot) << 16) | (offset << 1) | longint'(got.kind);
      if (have_key && key < last_key) fail($sformatf("%s out of order", where(got)));
      have_key = 1;
      last_key = key;

      // Counts for the edge tests
      if (got.kind == REC_DUMP) begin
        dumps[slot]++;
        if (offset == 0) dumps_at_first++;
        if (offset == BLOCK_SAMPLES - 1) dumps_at_last++;
      end else begin
        markers[slot]++;
        if (have_last[slot] && last_rec[slot].kind == REC_DUMP && last_rec[slot].sample == got.sample)
          markers_on_dump++;
      end
      last_rec[slot] = got;
      have_last[slot] = 1;

      check_independent(got, slot, cycle);

      // Match against the model
      forever begin
        eng_exp_item head;
        logic [SAMPLE_TAG_W-1:0] diff;
        if (exp_q[slot].size() == 0) begin
          fail($sformatf("%s unexpected: the model has no record pending for this channel", where(got)));
          return;
        end
        head = exp_q[slot][0];
        if (head.rec == got) begin
          void'(exp_q[slot].pop_front());
          matched++;
          return;
        end
        if (head.rec.sample == got.sample && head.rec.kind == got.kind) begin
          compare(got, head.rec);
          void'(exp_q[slot].pop_front());
          return;
        end
        if (head.optional) begin
          $display("[%0d] %s not sent; it was optional", cycle, where(head.rec));
          void'(exp_q[slot].pop_front());
          optional_dropped++;
          continue;
        end
        diff = got.sample - head.rec.sample;
        if (!diff[SAMPLE_TAG_W-1] && !(diff == 0 && got.kind < head.rec.kind)) begin
          fail($sformatf("%s missing (the engine sent %s next)", where(head.rec), where(got)));
          void'(exp_q[slot].pop_front());
          continue;
        end
        fail($sformatf("%s unexpected (the model expects %s next)", where(got), where(head.rec)));
        return;
      end
    endfunction

    // Events expected from the model
    function void expect_events(eng_event_t evs[$]);
      foreach (evs[i]) begin
        int found;
        found = -1;
        foreach (early_events[j]) if (found < 0 && early_events[j] == evs[i]) found = j;
        if (found >= 0) begin
          early_events.delete(found);
          events_matched++;
        end else begin
          exp_events.push_back(evs[i]);
        end
      end
    endfunction

    // One event from the engine
    function void check_event(eng_event_t evt, longint cycle);
      int found;
      found = -1;
      foreach (exp_events[j]) if (found < 0 && exp_events[j] == evt) found = j;
      if (found >= 0) begin
        exp_events.delete(found);
        events_matched++;
        $display("[%0d] event slot %0d cause %s session %0d", cycle, evt.slot, evt.cause.name(), evt.session);
        return;
      end
      if (evt.cause == CAUSE_HOST_STOP && host_stop_sent[evt.slot]) begin
        $display("[%0d] event slot %0d cause %s session %0d (after STOP)", cycle, evt.slot, evt.cause.name(), evt.session);
        return;
      end
      $display("[%0d] event slot %0d cause %s session %0d, not yet expected", cycle, evt.slot, evt.cause.name(), evt.session);
      early_events.push_back(evt);
    endfunction

    // Pending records that must still come
    function int pending();
      int n;
      n = 0;
      foreach (exp_q[s]) for (int i = 0; i < exp_q[s].size(); i++) if (!exp_q[s][i].optional) n++;
      return n;
    endfunction

    // End of test: nothing mandatory left, every event seen
    function void final_check();
      foreach (exp_q[s]) begin
        for (int i = 0; i < exp_q[s].size(); i++) begin
          if (!exp_q[s][i].optional) fail($sformatf("%s never arrived", where(exp_q[s][i].rec)));
        end
      end
      foreach (exp_events[i])
        fail($sformatf("event slot %0d cause %s session %0d never arrived", exp_events[i].slot,
                       exp_events[i].cause.name(), exp_events[i].session));
      foreach (early_events[i])
        fail($sformatf("event slot %0d cause %s session %0d not expected", early_events[i].slot,
                       early_events[i].cause.name(), early_events[i].session));
    endfunction
  endclass

endpackage
