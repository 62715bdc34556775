// Correlator engine reference model

package spt_eng_model_pkg;
  import spt_pkg::*;

  // Carrier table as printed in the specification, k = phi[31:28]
  localparam int MODEL_COS[16] = '{7, 5, 3, 1, -1, -3, -5, -7, -7, -5, -3, -1, 1, 3, 5, 7};
  localparam int MODEL_SIN[16] = '{1, 3, 5, 7, 7, 5, 3, 1, -1, -3, -5, -7, -7, -5, -3, -1};

  localparam longint TWO_32 = 64'sh1_0000_0000;
  localparam longint MASK_32 = 64'sh0_FFFF_FFFF;
  localparam longint ACC_HIGH = (64'sd1 <<< 27) - 1;
  localparam longint ACC_LOW = -(64'sd1 <<< 27);
  localparam longint NSAMP_LIMIT = (64'sd1 <<< 24) - 1;
  localparam int MODEL_CODE_WORDS = 384;

  // Replicas in the order of their offsets
  localparam int REP_E = 0;
  localparam int REP_L = 1;
  localparam int REP_P = 2;
  localparam int REP_VE = 3;
  localparam int REP_VL = 4;
  localparam int NUM_REP = 5;

  // Parity stop found by the model. first_use is the first sample whose
  // replicas need the bad word, and lead the samples that the prompt takes
  // to cover 64 chips at the channel's code rate there.
  typedef struct {
    int unsigned             slot;
    logic [SESSION_W-1:0]    session;
    logic [SAMPLE_TAG_W-1:0] first_use;
    longint                  lead;
  } parity_note_t;

  // Sample tag of an offset in a block
  function automatic logic [SAMPLE_TAG_W-1:0] sample_tag(input logic [BLOCK_TAG_W-1:0] block,
                                                        input int unsigned offset);
    logic [OFFSET_W-1:0] low;
    low = OFFSET_W'(offset);
    return {block, low};
  endfunction

  // Very-early and very-late offset, floor(2^32 / M) for sine-BOC
  function automatic longint model_ve_offset(input bit boc, input int m);
    if (!boc || m < 2) return 64'sh8000_0000;
    return TWO_32 / m;
  endfunction

  // Input power average of the intake: returns pa after a block with sum bp
  function automatic longint power_step(input bit first, input longint pa, input longint bp);
    if (first) return bp * 256;
    return pa + ((bp * 256 - pa) >>> 4);
  endfunction

  // Block power sum of 512 samples, bytes {q, i}
  function automatic longint block_power(input logic [7:0] samples[BLOCK_SAMPLES]);
    longint sum;
    sum = 0;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      longint xi, xq;
      xi = 2 * longint'($signed(samples[n][3:0])) + 1;
      xq = 2 * longint'($signed(samples[n][7:4])) + 1;
      sum += xi * xi + xq * xq;
    end
    return sum;
  endfunction

  // Carrier wipe-off of one sample byte {q, i} at carrier phase phi
  function automatic void wipe(input logic [7:0] sample, input longint phi,
                               output longint yi, output longint yq);
    longint xi, xq, c, s;
    int k;
    xi = 2 * longint'($signed(sample[3:0])) + 1;
    xq = 2 * longint'($signed(sample[7:4])) + 1;
    k = int'((phi >> 28) & 15);
    c = MODEL_COS[k];
    s = MODEL_SIN[k];
    yi = xi * c + xq * s;
    yq = xq * c - xi * s;
  endfunction

  // Saturating add of one accumulator part
  function automatic longint sat_add(input longint acc, input longint inc, inout bit sat);
    longint sum;
    sum = acc + inc;
    if (sum > ACC_HIGH) begin
      sat = 1'b1;
      return ACC_HIGH;
    end
    if (sum < ACC_LOW) begin
      sat = 1'b1;
      return ACC_LOW;
    end
    return sum;
  endfunction

  // Index moved by d with wrap at len; wrap is +1 past the end, -1 below 0
  function automatic longint wrap_move(input longint index, input longint d, input longint len,
                                       output int wrap);
    longint sum;
    sum = index + d;
    wrap = 0;
    if (len <= 0) return 0;
    if (sum >= len) wrap = 1;
    if (sum < 0) wrap = -1;
    sum = sum % len;
    if (sum < 0) sum += len;
    return sum;
  endfunction

  // One channel: host-side words, mailboxes and the context
  class spt_chan_model;
    int unsigned slot;
    int unsigned channel;
    bit          vevl_enable;
    bit          secondary_enable;

    // Code RAM as written by the host, and words written with bad parity
    logic [31:0] code[MODEL_CODE_WORDS];
    bit          code_bad[MODEL_CODE_WORDS];

    // Latest committed configuration and whether the context has taken it
    bit               cfg_committed;
    eng_cfg_t         cfg_latest;
    logic [GEN_W-1:0] gen_latest;
    bit               cfg_new;

    // Command and update mailboxes
    bit        start_armed;
    host_cmd_t start_cmd;
    bit        stop_pending;
    bit        upd_valid;
    nco_upd_t  upd_box;
    int        late_updates;

    // Context
    bit                      running;
    logic [SESSION_W-1:0]    session;
    eng_cfg_t                cfg;
    logic [GEN_W-1:0]        gen;
    bit                      pick_valid;
    eng_cfg_t                pick_cfg;
    logic [GEN_W-1:0]        pick_gen;
    logic [SAMPLE_TAG_W-1:0] start_sample;
    longint phi, cyc, crate, chip, frac, rate, echip, ecount, sec;
    bit     boundary;
    longint acc_re[NUM_CORR];
    longint acc_im[NUM_CORR];
    bit     sat[NUM_CORR];
    longint nsamp;
    longint ccount;

    // Update taken at this block's context load, applied at its first sample
    bit       upd_apply;
    nco_upd_t upd_now;

    // Stored context that reads back with bad parity
    bit state_bad;

    function new(int unsigned slot, int unsigned channel, bit vevl_enable, bit secondary_enable);
      this.slot = slot;
      this.channel = channel;
      this.vevl_enable = vevl_enable;
      this.secondary_enable = secondary_enable;
      foreach (code[w]) begin
        code[w] = '0;
        code_bad[w] = 1'b0;
      end
      cfg_committed = 1'b0;
      cfg_new = 1'b0;
      start_armed = 1'b0;
      stop_pending = 1'b0;
      upd_valid = 1'b0;
      late_updates = 0;
      running = 1'b0;
      session = '0;
      pick_valid = 1'b0;
      upd_apply = 1'b0;
      state_bad = 1'b0;
    endfunction

    // Clear accumulators, flags and nsamp
    function void clear_integration();
      for (int j = 0; j < NUM_CORR; j++) begin
        acc_re[j] = 0;
        acc_im[j] = 0;
        sat[j] = 1'b0;
      end
      nsamp = 0;
    endfunction

    // Initialize the context from a START and the latest configuration
    function void init_from(host_cmd_t cmd, logic [BLOCK_TAG_W-1:0] block);
      running = 1'b1;
      session = cmd.session;
      cfg = cfg_latest;
      gen = gen_latest;
      cfg_new = 1'b0;
      pick_valid = 1'b0;
      phi = longint'(cmd.init.carrier_phase);
      cyc = longint'($signed(cmd.init.carrier_cycles));
      crate = longint'($signed(cmd.init.carrier_rate));
      chip = longint'(cmd.init.code_chip);
      frac = longint'(cmd.init.code_frac);
      rate = longint'(cmd.init.code_rate);
      echip = longint'(cmd.init.epoch_chip);
      ecount = longint'(cmd.init.epoch_count);
      sec = longint'(cmd.init.sec_index);
      boundary = 1'b0;
      clear_integration();
      ccount = 0;
      start_sample = sample_tag(block, 0);
    endfunction

    // Context load for block b: START, then the update, then a new generation
    function void load(logic [BLOCK_TAG_W-1:0] b);
      upd_apply = 1'b0;
      if (start_armed && start_cmd.start_block == b) begin
        init_from(start_cmd, b);
        start_armed = 1'b0;
        stop_pending = 1'b0;
      end else if (stop_pending) begin
        running = 1'b0;
        stop_pending = 1'b0;
      end
      if (!running) return;

      if (upd_valid) begin
        if (upd_box.session != session) begin
          upd_valid = 1'b0;
        end else if (upd_box.apply_block == b) begin
          upd_apply = 1'b1;
          upd_now = upd_box;
          upd_valid = 1'b0;
        end else if (block_before(upd_box.apply_block, b)) begin
          // A late update can never apply: the model drops it and counts it.
          upd_valid = 1'b0;
          late_updates++;
        end
      end

      if (cfg_new) begin
        pick_valid = 1'b1;
        pick_cfg = cfg_latest;
        pick_gen = gen_latest;
        cfg_new = 1'b0;
      end
    endfunction

    // Apply a code step s (chips times 2^32, 34 bits signed)
    function void code_step(longint s);
      longint t, d;
      int wrap, sec_wrap;
      t = frac + s;
      d = t >>> 32;
      frac = t & MASK_32;
      chip = wrap_move(chip, d, longint'(cfg.code_len), wrap);
      if (wrap != 0) sec = wrap_move(sec, wrap, longint'(cfg.sec_len), sec_wrap);
      echip = wrap_move(echip, d, longint'(cfg.epoch_len), wrap);
    endfunction

    // Step 1 of the first sample of a block
    function void apply_update();
      rate = longint'(upd_now.code_rate);
      crate = longint'($signed(upd_now.carrier_rate));
      code_step(longint'($signed(upd_now.code_step)));
      upd_apply = 1'b0;
    endfunction

    // Offset of a replica, chips times 2^32
    function longint rep_offset(int r);
      longint hs, v;
      hs = longint'(cfg.half_spacing);
      v = model_ve_offset(cfg.boc, int'(cfg.boc_m));
      case (r)
        REP_E:   return hs;
        REP_L:   return -hs;
        REP_VE:  return v;
        REP_VL:  return -v;
        default: return 0;
      endcase
    endfunction

    // Chip, fraction and secondary index of a replica
    function void rep_position(int r, output longint rchip, output longint rfrac,
                               output longint rsec);
      longint t, d;
      int wrap, sec_wrap;
      t = frac + rep_offset(r);
      d = t >>> 32;
      rfrac = t & MASK_32;
      rchip = wrap_move(chip, d, longint'(cfg.code_len), wrap);
      rsec = sec;
      if (wrap != 0) rsec = wrap_move(sec, wrap, longint'(cfg.sec_len), sec_wrap);
    endfunction

    // Code word holding chip j, and secondary word holding index i
    function int code_word_of(longint j);
      return int'(j >> 5);
    endfunction

    function bit sec_used();
      return secondary_enable && cfg.sec_len != 0;
    endfunction

    function int sec_word_of(longint i);
      return SEC_BASE_WORD + int'(i >> 5);
    endfunction

    // Replica level, +1 for bit 0 and -1 for bit 1
    function longint rep_level(longint rchip, longint rsec);
      bit c, s;
      c = code[code_word_of(rchip)][rchip & 31];
      s = 1'b0;
      if (sec_used()) s = code[sec_word_of(rsec)][rsec & 31];
      return (c ^ s) ? -1 : 1;
    endfunction

    // True when a replica of this sample needs a word with bad parity
    function bit needs_bad_word();
      for (int r = 0; r < NUM_REP; r++) begin
        longint rchip, rfrac, rsec;
        if (!vevl_enable && (r == REP_VE || r == REP_VL)) continue;
        rep_position(r, rchip, rfrac, rsec);
        if (code_bad[code_word_of(rchip)]) return 1'b1;
        if (sec_used() && code_bad[sec_word_of(rsec)]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Step 4: correlate one sample
    function void correlate(logic [7:0] sample);
      longint yi, yq;
      longint level[NUM_REP];
      longint sub[NUM_REP];
      longint gate[NUM_CORR];
      longint sign[NUM_CORR];
      longint m;

      wipe(sample, phi, yi, yq);
      m = longint'(cfg.boc_m);

      // Replica levels and sub-chip indices
      for (int r = 0; r < NUM_REP; r++) begin
        longint rchip, rfrac, rsec;
        rep_position(r, rchip, rfrac, rsec);
        level[r] = rep_level(rchip, rsec);
        sub[r] = cfg.boc ? ((rfrac * m) >> 32) : 0;
      end

      // Gates and signs
      if (cfg.boc) begin
        gate[CORR_E1] = (sub[REP_E] == 0) ? 1 : 0;
        gate[CORR_E2] = (sub[REP_E] == m - 1) ? 1 : 0;
        gate[CORR_L1] = (sub[REP_L] == 0) ? 1 : 0;
        gate[CORR_L2] = (sub[REP_L] == m - 1) ? 1 : 0;
        sign[CORR_P] = level[REP_P] * ((sub[REP_P] % 2 == 0) ? 1 : -1);
        sign[CORR_VE] = level[REP_VE] * ((sub[REP_VE] % 2 == 0) ? 1 : -1);
        sign[CORR_VL] = level[REP_VL] * ((sub[REP_VL] % 2 == 0) ? 1 : -1);
      end else begin
        gate[CORR_E1] = 1;
        gate[CORR_E2] = 0;
        gate[CORR_L1] = 1;
        gate[CORR_L2] = 0;
        sign[CORR_P] = level[REP_P];
        sign[CORR_VE] = level[REP_VE];
        sign[CORR_VL] = level[REP_VL];
      end
      sign[CORR_E1] = level[REP_E];
      sign[CORR_E2] = level[REP_E];
      sign[CORR_L1] = level[REP_L];
      sign[CORR_L2] = level[REP_L];
      gate[CORR_P] = 1;
      gate[CORR_VE] = 1;
      gate[CORR_VL] = 1;

      // Accumulate
      for (int j = 0; j < NUM_CORR; j++) begin
        longint g;
        g = gate[j] * sign[j];
        acc_re[j] = sat_add(acc_re[j], g * yi, sat[j]);
        acc_im[j] = sat_add(acc_im[j], g * yq, sat[j]);
      end
      if (nsamp < NSAMP_LIMIT) nsamp++;
      ccount = (ccount + 1) & MASK_32;
    endfunction

    // Step 5: advance both NCOs
    function void advance();
      longint sum;
      longint crate_u;
      int wrap, sec_wrap;
      crate_u = crate & MASK_32;
      sum = phi + crate_u;
      if (sum >= TWO_32 && crate >= 0) cyc++;
      if (sum < TWO_32 && crate < 0) cyc--;
      cyc = longint'($signed(32'(cyc)));
      phi = sum & MASK_32;

      sum = frac + rate;
      frac = sum & MASK_32;
      if (sum >= TWO_32) begin
        chip = wrap_move(chip, 1, longint'(cfg.code_len), wrap);
        if (wrap != 0) sec = wrap_move(sec, 1, longint'(cfg.sec_len), sec_wrap);
        echip = wrap_move(echip, 1, longint'(cfg.epoch_len), wrap);
        if (wrap != 0) begin
          // Wrap at or past integ_epochs: a START can take a configuration
          // committed after it with fewer epochs than the handover's ecount.
          ecount++;
          if (ecount >= longint'(cfg.integ_epochs)) begin
            ecount = 0;
            boundary = 1'b1;
          end
        end
      end
    endfunction

    // Dump record at epoch sample tag
    function dump_rec_t make_dump(logic [SAMPLE_TAG_W-1:0] tag, logic [POWER_W-1:0] power_ref);
      dump_rec_t rec;
      rec = '0;
      rec.kind = REC_DUMP;
      rec.channel = CHANNEL_W'(channel);
      rec.session = session;
      rec.gen = gen;
      rec.sample = tag;
      rec.code_rate = 32'(rate);
      rec.carrier_rate = 32'(crate);
      for (int j = 0; j < NUM_CORR; j++) begin
        if (!vevl_enable && (j == CORR_VE || j == CORR_VL)) continue;
        rec.acc[j].re = ACC_W'(acc_re[j]);
        rec.acc[j].im = ACC_W'(acc_im[j]);
        rec.sat[j] = sat[j];
      end
      rec.nsamp = NSAMP_W'(nsamp);
      rec.power_ref = power_ref;
      return rec;
    endfunction

    // Marker record at measurement sample tag
    function dump_rec_t make_marker(logic [SAMPLE_TAG_W-1:0] tag);
      dump_rec_t rec;
      rec = '0;
      rec.kind = REC_MARKER;
      rec.channel = CHANNEL_W'(channel);
      rec.session = session;
      rec.gen = gen;
      rec.sample = tag;
      rec.code_rate = 32'(rate);
      rec.carrier_rate = 32'(crate);
      rec.code_chip = CODE_CHIP_W'(chip);
      rec.code_frac = 32'(frac);
      rec.carrier_phase = 32'(phi);
      rec.carrier_cycles = 32'(cyc);
      rec.sec_index = SEC_INDEX_W'(sec);
      rec.corr_count = 32'(ccount);
      return rec;
    endfunction

    // Samples the prompt needs for 64 chips at the current code rate
    function longint lead_samples();
      if (rate <= 0) return 64'sd1 <<< 40;
      return (64 * TWO_32 + rate - 1) / rate;
    endfunction
  endclass

  // One engine of eight channels
  class spt_eng_model;
    int unsigned   engine_index;
    bit            vevl_enable;
    bit            secondary_enable;
    spt_chan_model chan[CHANNELS_PER_ENGINE];

    // Channel events (parity, overrun) in the order the model found them
    eng_event_t   events[$];
    parity_note_t parity_notes[$];

    // Per-block hook: samples correlated for each slot in the last block
    int unsigned  corr_samples[CHANNELS_PER_ENGINE];

    function new(int unsigned engine_index = 0, bit vevl_enable = 1'b1,
                 bit secondary_enable = 1'b1);
      this.engine_index = engine_index;
      this.vevl_enable = vevl_enable;
      this.secondary_enable = secondary_enable;
      foreach (chan[s]) begin
        chan[s] = new(s, engine_index * CHANNELS_PER_ENGINE + s, vevl_enable, secondary_enable);
        corr_samples[s] = 0;
      end
    endfunction

    // Host write of code-RAM word (0..383) of a slot; inject marks bad parity
    function void write_code(int unsigned slot, int unsigned word, logic [31:0] data,
                             bit inject = 1'b0);
      chan[slot].code[word] = data;
      chan[slot].code_bad[word] = inject;
    endfunction

    // Host command: CONFIG commits a generation, START arms, STOP stops at the next load
    function void command(host_cmd_t cmd);
      spt_chan_model ch;
      ch = chan[cmd.slot];
      case (cmd.kind)
        CMD_CONFIG: begin
          ch.cfg_latest = cmd.cfg;
          ch.gen_latest = cmd.gen;
          ch.cfg_committed = 1'b1;
          ch.cfg_new = 1'b1;
        end
        CMD_START: begin
          ch.start_armed = 1'b1;
          ch.start_cmd = cmd;
        end
        CMD_STOP: begin
          ch.start_armed = 1'b0;
          ch.stop_pending = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // NCO update from the loop processor into the slot's mailbox
    function void update(nco_upd_t upd);
      chan[upd.slot].upd_valid = 1'b1;
      chan[upd.slot].upd_box = upd;
    endfunction

    // Overrun seen at a hand-over: every running channel goes idle
    function void overrun();
      foreach (chan[s]) begin
        if (chan[s].running) begin
          eng_event_t evt;
          evt.slot = SLOT_W'(s);
          evt.cause = CAUSE_OVERRUN;
          evt.session = chan[s].session;
          events.push_back(evt);
          chan[s].running = 1'b0;
        end
      end
    endfunction

    // Stored context of a slot corrupted: its next load reads bad parity
    function void state_parity(int unsigned slot);
      chan[slot].state_bad = 1'b1;
    endfunction

    // True when a slot's context is running
    function bit running(int unsigned slot);
      return chan[slot].running;
    endfunction

    // Correlate one handed-over block: records go to recs in emission order
    function void process_block(logic [BLOCK_TAG_W-1:0] block_tag,
                                logic [7:0] samples[BLOCK_SAMPLES], bit meas_valid,
                                logic [SAMPLE_TAG_W-1:0] meas_sample,
                                logic [POWER_W-1:0] power_ref, ref dump_rec_t recs[$]);
      bit meas_here;
      int unsigned meas_offset;
      meas_here = meas_valid && (meas_sample[SAMPLE_TAG_W-1:OFFSET_W] == block_tag);
      meas_offset = int'(meas_sample[OFFSET_W-1:0]);

      foreach (chan[s]) begin
        spt_chan_model ch;
        ch = chan[s];
        corr_samples[s] = 0;

        // Stop on a context read with bad parity. A START due in this block
        // takes its context from the mailbox instead, and a STOP goes idle
        // quietly. The load still takes the mailbox's update.
        if (ch.state_bad) begin
          if (ch.start_armed && ch.start_cmd.start_block == block_tag) begin
            ch.state_bad = 1'b0;
          end else if (ch.running && !ch.stop_pending) begin
            eng_event_t evt;
            evt.slot = SLOT_W'(s);
            evt.cause = CAUSE_PARITY;
            evt.session = ch.session;
            events.push_back(evt);
            ch.running = 1'b0;
            ch.upd_valid = 1'b0;
            ch.state_bad = 1'b0;
            continue;
          end
        end

        ch.load(block_tag);
        if (!ch.running) continue;

        for (int n = 0; n < BLOCK_SAMPLES; n++) begin
          logic [SAMPLE_TAG_W-1:0] tag;
          tag = sample_tag(block_tag, n);

          // Update
          if (n == 0 && ch.upd_apply) ch.apply_update();

          // Dump, then switch to a picked-up generation
          if (ch.boundary) begin
            recs.push_back(ch.make_dump(tag, power_ref));
            ch.clear_integration();
            ch.boundary = 1'b0;
            if (ch.pick_valid) begin
              ch.cfg = ch.pick_cfg;
              ch.gen = ch.pick_gen;
              ch.pick_valid = 1'b0;
            end
          end

          // Marker
          if (meas_here && n == meas_offset) recs.push_back(ch.make_marker(tag));

          // Stop on a bad code word before it is used
          if (ch.needs_bad_word()) begin
            eng_event_t evt;
            parity_note_t note;
            evt.slot = SLOT_W'(s);
            evt.cause = CAUSE_PARITY;
            evt.session = ch.session;
            events.push_back(evt);
            note.slot = s;
            note.session = ch.session;
            note.first_use = tag;
            note.lead = ch.lead_samples();
            parity_notes.push_back(note);
            ch.running = 1'b0;
            break;
          end

          // Correlate and advance
          ch.correlate(samples[n]);
          corr_samples[s]++;
          ch.advance();
        end
      end
    endfunction
  endclass

endpackage
