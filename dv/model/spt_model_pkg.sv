// Sampit-BB block-level reference model

package spt_model_pkg;
  import spt_pkg::*;
  import spt_eng_model_pkg::*;
  import spt_lp_model_pkg::*;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Global registers
  localparam logic [19:0] REG_VERSION = 20'h000;
  localparam logic [19:0] REG_BUILD = 20'h004;
  localparam logic [19:0] REG_CONTROL = 20'h008;
  localparam logic [19:0] REG_SAMPLE_COUNT_LO = 20'h010;
  localparam logic [19:0] REG_SAMPLE_COUNT_HI = 20'h014;
  localparam logic [19:0] REG_FILL_BLOCK = 20'h018;
  localparam logic [19:0] REG_MEAS_PERIOD = 20'h020;
  localparam logic [19:0] REG_MEAS_FIRST_LO = 20'h024;
  localparam logic [19:0] REG_MEAS_FIRST_HI = 20'h028;
  localparam logic [19:0] REG_MEAS_CONTROL = 20'h02C;
  localparam logic [19:0] REG_IRQ_STATUS = 20'h030;
  localparam logic [19:0] REG_IRQ_ENABLE = 20'h034;
  localparam logic [19:0] REG_CHAN_EVENT_LO = 20'h038;
  localparam logic [19:0] REG_CHAN_EVENT_HI = 20'h03C;
  localparam logic [19:0] REG_RECORD_DROPS = 20'h040;
  localparam logic [19:0] REG_REFUSAL = 20'h044;

  // Windows
  localparam int unsigned CHAN_BASE = 'h01000;
  localparam int unsigned CHAN_STRIDE = 'h80;
  localparam int unsigned CODE_BASE = 'h40000;
  localparam int unsigned CODE_STRIDE = 'h800;
  localparam int unsigned NUM_CHANNELS = 64;
  localparam int unsigned CODE_WINDOW_WORDS = 512;
  localparam int unsigned CHAN_WORDS = 32;
  localparam int unsigned MON_BASE = MON_WINDOW_BASE;
  localparam int unsigned MON_STRIDE = MON_WINDOW_SIZE;
  localparam int unsigned MON_WORDS = LP_CFG_WORDS - CFG_WORDS;
  // Shadow words: the channel window, then the monitor window
  localparam int unsigned SHADOW_WORDS = CHAN_WORDS + MON_WORDS;

  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;

  // Slot length bounds for the overrun decision; the margin covers the hand-over latency
  localparam int unsigned SLOT_CYCLES_MIN = 512;
  localparam int unsigned SLOT_CYCLES_MAX = 528;
  localparam int unsigned HANDOVER_MARGIN = 32;

  // Interrupt causes
  localparam int unsigned IRQ_CHANNEL = 0;
  localparam int unsigned IRQ_PARITY = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_RECORD_LOSS = 3;
  localparam int unsigned IRQ_REFUSED = 4;

  // COMMAND codes
  localparam logic [1:0] OP_COMMIT = 2'd1;
  localparam logic [1:0] OP_START = 2'd2;
  localparam logic [1:0] OP_STOP = 2'd3;

  // Channel word indexes (offset / 4)
  localparam int unsigned W_MODE = CH_MODE / 4;
  localparam int unsigned W_CODE = CH_CODE / 4;
  localparam int unsigned W_INTEG = CH_INTEG / 4;
  localparam int unsigned W_SPACING = CH_SPACING / 4;
  localparam int unsigned W_KAPPA = CH_KAPPA / 4;
  localparam int unsigned W_LOCK_STATUS = CH_LOCK_STATUS / 4;
  localparam int unsigned W_HO_START = CH_HO_START / 4;
  localparam int unsigned W_HO_CHIP = CH_HO_CHIP / 4;
  localparam int unsigned W_HO_FRAC = CH_HO_FRAC / 4;
  localparam int unsigned W_HO_CODE_RATE = CH_HO_CODE_RATE / 4;
  localparam int unsigned W_HO_PHASE = CH_HO_PHASE / 4;
  localparam int unsigned W_HO_CARR_RATE = CH_HO_CARR_RATE / 4;
  localparam int unsigned W_HO_COUNTS = CH_HO_COUNTS / 4;
  localparam int unsigned W_COMMAND = CH_COMMAND / 4;

  // Loop-processor numbers of the monitor-window words
  localparam int unsigned W_MON2 = CFG_WORDS + MON_MON2 / 4;
  localparam int unsigned W_REC0 = CFG_WORDS + MON_REC0 / 4;
  localparam int unsigned W_REC1 = CFG_WORDS + MON_REC1 / 4;
  localparam int unsigned W_MON3 = LPW_MON3;

  typedef logic [REC_BEATS-1:0][63:0] rec_beats_t;

  // Lock status of a channel before and after one of its dumps
  typedef struct {
    logic [SAMPLE_TAG_W-1:0] sample;
    lp_status_t              previous;
    lp_status_t              current;
  } stat_entry_t;

  // Expected result of a register read; mask marks the bits the model knows
  typedef struct {
    logic [31:0] data;
    logic [31:0] mask;
    logic [1:0]  resp;
    bit          resp_known;
  } read_exp_t;

  // Register address helpers
  function automatic logic [19:0] chan_addr(int unsigned channel, int unsigned offset);
    return 20'(CHAN_BASE + channel * CHAN_STRIDE + offset);
  endfunction

  function automatic logic [19:0] mon_addr(int unsigned channel, int unsigned offset);
    return 20'(MON_BASE + channel * MON_STRIDE + offset);
  endfunction

  // Address of loop-processor configuration word w (0 to 26)
  function automatic logic [19:0] cfg_addr(int unsigned channel, int unsigned w);
    if (w < CFG_WORDS) return chan_addr(channel, 4 * w);
    return mon_addr(channel, 4 * (w - CFG_WORDS));
  endfunction

  // Shadow index of loop-processor configuration word w
  function automatic int unsigned shadow_index(int unsigned w);
    return w < CFG_WORDS ? w : CHAN_WORDS + w - CFG_WORDS;
  endfunction

  function automatic logic [19:0] code_addr(int unsigned channel, int unsigned word);
    return 20'(CODE_BASE + channel * CODE_STRIDE + 4 * word);
  endfunction

  // Stream beats of a record
  function automatic void format_record(input meas_rec_t r, output rec_beats_t b);
    b[0] = '0;
    b[0][63:60] = REC_TYPE_MEAS;
    b[0][59:54] = r.channel;
    b[0][53:46] = r.session;
    b[0][45:42] = r.gen;
    b[0][40:0] = r.sample;
    b[1] = '0;
    b[1][56:46] = r.sec_index;
    b[1][45:32] = r.code_chip;
    b[1][31:0] = r.code_frac;
    b[2] = {r.carrier_cycles, r.carrier_phase};
    b[3] = {r.code_rate, r.carrier_rate};
    b[4] = {r.flags, r.cn0, r.corr_count};
    b[5] = {32'd0, r.lock_time};
  endfunction

  // Record fields from stream beats
  function automatic void parse_record(input rec_beats_t b, output meas_rec_t r,
                                       output logic [3:0] kind, output logic [63:0] unused);
    r = '0;
    kind = b[0][63:60];
    r.channel = b[0][59:54];
    r.session = b[0][53:46];
    r.gen = b[0][45:42];
    r.sample = b[0][40:0];
    r.sec_index = b[1][56:46];
    r.code_chip = b[1][45:32];
    r.code_frac = b[1][31:0];
    r.carrier_cycles = b[2][63:32];
    r.carrier_phase = b[2][31:0];
    r.code_rate = b[3][63:32];
    r.carrier_rate = b[3][31:0];
    r.flags = b[4][63:48];
    r.cn0 = b[4][47:32];
    r.corr_count = b[4][31:0];
    r.lock_time = b[5][31:0];
    unused = {23'd0, b[0][41], b[1][63:57], b[5][63:32], 1'b0};
  endfunction

  // Field-by-field differences of two records, empty when equal
  function automatic string diff_meas(meas_rec_t exp, meas_rec_t got, logic [15:0] flag_mask);
    string s;
    s = "";
    if (exp.channel !== got.channel) s = {s, $sformatf(" channel exp %0d got %0d;", exp.channel, got.channel)};
    if (exp.session !== got.session) s = {s, $sformatf(" session exp %0d got %0d;", exp.session, got.session)};
    if (exp.gen !== got.gen) s = {s, $sformatf(" gen exp %0d got %0d;", exp.gen, got.gen)};
    if (exp.sample !== got.sample) s = {s, $sformatf(" sample exp %h got %h;", exp.sample, got.sample)};
    if (exp.sec_index !== got.sec_index) s = {s, $sformatf(" sec exp %0d got %0d;", exp.sec_index, got.sec_index)};
    if (exp.code_chip !== got.code_chip) s = {s, $sformatf(" chip exp %0d got %0d;", exp.code_chip, got.code_chip)};
    if (exp.code_frac !== got.code_frac) s = {s, $sformatf(" frac exp %h got %h;", exp.code_frac, got.code_frac)};
    if (exp.carrier_cycles !== got.carrier_cycles)
      s = {s, $sformatf(" cyc exp %0d got %0d;", exp.carrier_cycles, got.carrier_cycles)};
    if (exp.carrier_phase !== got.carrier_phase)
      s = {s, $sformatf(" phi exp %h got %h;", exp.carrier_phase, got.carrier_phase)};
    if (exp.code_rate !== got.code_rate) s = {s, $sformatf(" rate exp %h got %h;", exp.code_rate, got.code_rate)};
    if (exp.carrier_rate !== got.carrier_rate)
      s = {s, $sformatf(" crate exp %h got %h;", exp.carrier_rate, got.carrier_rate)};
    if ((exp.flags & flag_mask) !== (got.flags & flag_mask))
      s = {s, $sformatf(" flags exp %h got %h;", exp.flags & flag_mask, got.flags & flag_mask)};
    if (exp.cn0 !== got.cn0) s = {s, $sformatf(" cn0 exp %0d got %0d;", exp.cn0, got.cn0)};
    if (exp.corr_count !== got.corr_count)
      s = {s, $sformatf(" ccount exp %0d got %0d;", exp.corr_count, got.corr_count)};
    if (exp.lock_time !== got.lock_time)
      s = {s, $sformatf(" lock_time exp %0d got %0d;", exp.lock_time, got.lock_time)};
    return s;
  endfunction

  function automatic string diff_dump(dump_rec_t exp, dump_rec_t got);
    string s;
    s = "";
    if (exp.kind !== got.kind) s = {s, $sformatf(" kind exp %0d got %0d;", exp.kind, got.kind)};
    if (exp.channel !== got.channel) s = {s, $sformatf(" channel exp %0d got %0d;", exp.channel, got.channel)};
    if (exp.session !== got.session) s = {s, $sformatf(" session exp %0d got %0d;", exp.session, got.session)};
    if (exp.gen !== got.gen) s = {s, $sformatf(" gen exp %0d got %0d;", exp.gen, got.gen)};
    if (exp.sample !== got.sample) s = {s, $sformatf(" sample exp %h got %h;", exp.sample, got.sample)};
    if (exp.code_rate !== got.code_rate) s = {s, $sformatf(" code_rate exp %h got %h;", exp.code_rate, got.code_rate)};
    if (exp.carrier_rate !== got.carrier_rate)
      s = {s, $sformatf(" carrier_rate exp %h got %h;", exp.carrier_rate, got.carrier_rate)};
    for (int j = 0; j < NUM_CORR; j++) begin
      if (exp.acc[j].re !== got.acc[j].re)
        s = {s, $sformatf(" acc[%0d].re exp %0d got %0d;", j, exp.acc[j].re, got.acc[j].re)};
      if (exp.acc[j].im !== got.acc[j].im)
        s = {s, $sformatf(" acc[%0d].im exp %0d got %0d;", j, exp.acc[j].im, got.acc[j].im)};
    end
    if (exp.sat !== got.sat) s = {s, $sformatf(" sat exp %b got %b;", exp.sat, got.sat)};
    if (exp.nsamp !== got.nsamp) s = {s, $sformatf(" nsamp exp %0d got %0d;", exp.nsamp, got.nsamp)};
    if (exp.power_ref !== got.power_ref)
      s = {s, $sformatf(" power_ref exp %0d got %0d;", exp.power_ref, got.power_ref)};
    if (exp.code_chip !== got.code_chip) s = {s, $sformatf(" code_chip exp %0d got %0d;", exp.code_chip, got.code_chip)};
    if (exp.code_frac !== got.code_frac) s = {s, $sformatf(" code_frac exp %h got %h;", exp.code_frac, got.code_frac)};
    if (exp.carrier_phase !== got.carrier_phase)
      s = {s, $sformatf(" carrier_phase exp %h got %h;", exp.carrier_phase, got.carrier_phase)};
    if (exp.carrier_cycles !== got.carrier_cycles)
      s = {s, $sformatf(" carrier_cycles exp %0d got %0d;", exp.carrier_cycles, got.carrier_cycles)};
    if (exp.sec_index !== got.sec_index) s = {s, $sformatf(" sec_index exp %0d got %0d;", exp.sec_index, got.sec_index)};
    if (exp.corr_count !== got.corr_count)
      s = {s, $sformatf(" corr_count exp %0d got %0d;", exp.corr_count, got.corr_count)};
    return s;
  endfunction

  function automatic string diff_upd(nco_upd_t exp, nco_upd_t got);
    string s;
    s = "";
    if (exp.slot !== got.slot) s = {s, $sformatf(" slot exp %0d got %0d;", exp.slot, got.slot)};
    if (exp.session !== got.session) s = {s, $sformatf(" session exp %0d got %0d;", exp.session, got.session)};
    if (exp.apply_block !== got.apply_block)
      s = {s, $sformatf(" apply_block exp %0d got %0d;", exp.apply_block, got.apply_block)};
    if (exp.code_rate !== got.code_rate) s = {s, $sformatf(" code_rate exp %h got %h;", exp.code_rate, got.code_rate)};
    if (exp.carrier_rate !== got.carrier_rate)
      s = {s, $sformatf(" carrier_rate exp %h got %h;", exp.carrier_rate, got.carrier_rate)};
    if (exp.code_step !== got.code_step) s = {s, $sformatf(" code_step exp %0d got %0d;", exp.code_step, got.code_step)};
    return s;
  endfunction

  // Register file, commands, intake, measurement sequence and record output
  class spt_model;
    int unsigned num_engines;
    bit          vevl_enable;
    bit          secondary_enable;

    spt_eng_model eng[];
    spt_lp_model  lp;

    // Global registers
    logic [1:0]  control;
    longint unsigned sample_count;
    logic [31:0] count_hi_latch;
    logic [31:0] meas_period;
    logic [63:0] meas_first;
    bit          meas_enable;
    longint unsigned meas_next;
    logic [4:1]  irq_sticky;
    logic [4:0]  irq_enable;
    logic [63:0] chan_event;
    logic [31:0] record_drops;
    logic [11:0] refusal;

    // Channel words, with written and bad-parity marks
    logic [31:0] words[NUM_CHANNELS][SHADOW_WORDS];
    bit          word_known[NUM_CHANNELS][SHADOW_WORDS];
    bit          word_bad[NUM_CHANNELS][SHADOW_WORDS];

    // Channel state behind STATUS
    logic [31:0]          committed[NUM_CHANNELS][LP_CFG_WORDS];
    bit                   has_commit[NUM_CHANNELS];
    logic [GEN_W-1:0]     gen[NUM_CHANNELS];
    logic [SESSION_W-1:0] session[NUM_CHANNELS];
    bit                   running[NUM_CHANNELS];
    bit                   busy[NUM_CHANNELS];
    logic [GEN_W-1:0]     busy_gen[NUM_CHANNELS];
    logic [3:0]           cause[NUM_CHANNELS];
    bit                   cause_known[NUM_CHANNELS];
    lp_status_t           lock[NUM_CHANNELS];
    // Hand-over count at a channel's last stop by an error, which the block
    // reports only once it has processed that block
    longint               stop_block[NUM_CHANNELS];

    // Code RAM as written
    logic [31:0] code_mem[int];
    bit          code_bad[int];

    // Intake
    logic [7:0]  block_samples[BLOCK_SAMPLES];
    longint      block_power_sum;
    longint      power_avg;
    bit          first_block;
    int unsigned blocks_handed;

    // Clock cycle of the current call, from the testbench; 0 when unknown
    longint unsigned now;
    longint unsigned last_handover_at;
    int unsigned     slots_last[];
    int unsigned     overruns;

    // True while every record of the last hand-over has been processed by the block
    bit settled;
    // True while no sample can arrive, so the counter reads exactly
    bit samples_quiet;

    // Expected transactions per channel, in order
    dump_rec_t exp_dump[NUM_CHANNELS][$];
    nco_upd_t  exp_upd[NUM_CHANNELS][$];
    meas_rec_t exp_rec[NUM_CHANNELS][$];
    // Every expected record in the order the loop processor writes it
    meas_rec_t rec_order[$];

    // Counters for progress lines
    int unsigned n_dumps;
    int unsigned n_markers;
    int unsigned n_updates;
    int unsigned n_records;

    // Messages of model-level faults (unsupported or undefined use)
    string notes[$];

    // Print the loop processor's intermediate values of every dump
    bit trace_lp;

    // Status history of every processed dump, kept when a test asks for it
    bit          keep_stat_log;
    stat_entry_t stat_log[NUM_CHANNELS][$];

    function new(int unsigned num_engines, bit vevl_enable, bit secondary_enable);
      this.num_engines = num_engines;
      this.vevl_enable = vevl_enable;
      this.secondary_enable = secondary_enable;
      reset();
    endfunction

    // State after rst_n
    function void reset();
      eng = new[num_engines];
      foreach (eng[e]) eng[e] = new(e, vevl_enable, secondary_enable);
      slots_last = new[num_engines];
      foreach (slots_last[e]) slots_last[e] = 0;
      last_handover_at = 0;
      overruns = 0;
      lp = new(NUM_CHANNELS);
      control = '0;
      sample_count = 0;
      count_hi_latch = '0;
      meas_period = '0;
      meas_first = '0;
      meas_enable = 1'b0;
      meas_next = 0;
      irq_sticky = '0;
      irq_enable = '0;
      chan_event = '0;
      record_drops = '0;
      refusal = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int w = 0; w < SHADOW_WORDS; w++) begin
          word_known[c][w] = 1'b0;
          word_bad[c][w] = 1'b0;
          words[c][w] = '0;
        end
        has_commit[c] = 1'b0;
        gen[c] = '0;
        session[c] = '0;
        running[c] = 1'b0;
        busy[c] = 1'b0;
        busy_gen[c] = '0;
        cause[c] = '0;
        cause_known[c] = 1'b1;
        lock[c] = '0;
        stop_block[c] = -1;
        exp_dump[c].delete();
        exp_upd[c].delete();
        exp_rec[c].delete();
        stat_log[c].delete();
      end
      rec_order.delete();
      code_mem.delete();
      code_bad.delete();
      block_power_sum = 0;
      power_avg = 0;
      first_block = 1'b1;
      blocks_handed = 0;
      settled = 1'b1;
      samples_quiet = 1'b1;
    endfunction

    // True while the block may not yet show an error stop of the last hand-over
    function bit stop_pending(int unsigned c);
      return !settled && stop_block[c] >= 0 && stop_block[c] + 1 == longint'(blocks_handed);
    endfunction

    function logic [63:0] pending_stops();
      logic [63:0] r;
      for (int c = 0; c < NUM_CHANNELS; c++) r[c] = stop_pending(c);
      return r;
    endfunction

    function bit channel_built(int unsigned c);
      return c < num_engines * CHANNELS_PER_ENGINE;
    endfunction

    function logic [31:0] fill_block();
      return 32'(sample_count >> OFFSET_W);
    endfunction

    function logic [4:0] irq_status();
      return {irq_sticky, |chan_event};
    endfunction

    function bit irq_level();
      return |(irq_status() & irq_enable);
    endfunction

    // Engine-side configuration of a word set
    function eng_cfg_t eng_cfg(logic [31:0] w[LP_CFG_WORDS]);
      eng_cfg_t cfg;
      cfg.boc = w[W_MODE][0];
      cfg.boc_m = w[W_MODE][7:4];
      cfg.code_len = w[W_CODE][13:0];
      cfg.epoch_len = w[W_CODE][29:16];
      cfg.integ_epochs = w[W_INTEG][7:0];
      cfg.sec_len = w[W_INTEG][27:16];
      cfg.half_spacing = w[W_SPACING];
      return cfg;
    endfunction

    // Refusal bookkeeping
    function void refuse(int unsigned c, cause_e why);
      cause[c] = why;
      cause_known[c] = 1'b1;
      refusal = {why, 2'b00, 6'(c)};
      irq_sticky[IRQ_REFUSED] = 1'b1;
    endfunction

    // COMMIT checks on the shadow words
    function bit config_ok(int unsigned c);
      logic [31:0] mode, code, integ, spacing, kappa, rec0, mon0, mon1;
      longint m, code_len, epoch_len, epochs, integ_epochs, sec_len;
      mode = words[c][W_MODE];
      rec0 = words[c][shadow_index(W_REC0)];
      mon0 = words[c][CH_MON0 / 4];
      mon1 = words[c][CH_MON1 / 4];
      code = words[c][W_CODE];
      integ = words[c][W_INTEG];
      spacing = words[c][W_SPACING];
      kappa = words[c][W_KAPPA];
      m = longint'(mode[7:4]);
      code_len = longint'(code[13:0]);
      epoch_len = longint'(code[29:16]);
      epochs = longint'(integ[15:8]);
      integ_epochs = longint'(integ[7:0]);
      sec_len = longint'(integ[27:16]);
      if (mode[0] && (m < 2 || m > 12 || m % 2 != 0)) return 1'b0;
      if (code_len == 0 || code_len > MAX_CODE_LEN) return 1'b0;
      if (epoch_len == 0) return 1'b0;
      if (epochs * epoch_len != code_len) return 1'b0;
      if (integ_epochs == 0) return 1'b0;
      if (sec_len > MAX_SEC_LEN) return 1'b0;
      if (!secondary_enable && sec_len != 0) return 1'b0;
      if (spacing >= 32'h8000_0000) return 1'b0;
      if (mode[0]) begin
        for (int i = 0; i < 2; i++) begin
          longint k;
          logic [127:0] lhs, rhs;
          k = longint'(i == 0 ? kappa[7:0] : kappa[15:8]);
          lhs = 128'(m) * 128'(spacing) * 128'(512 - k);
          rhs = (128'd1 << 32) * 128'(256 - k);
          if (lhs >= rhs) return 1'b0;
        end
        if (!recovery_ok(m, kappa[7:0], rec0)) return 1'b0;

        // Settling must outlast the seed of the energy average
        if (longint'(mon1[31:24]) < (longint'(1) << mon0[11:8])) return 1'b0;
      end
      if (running[c]) begin
        if (code != committed[c][W_CODE]) return 1'b0;
        if (integ[27:8] != committed[c][W_INTEG][27:8]) return 1'b0;
        if (mode[0] != committed[c][W_MODE][0]) return 1'b0;
        if (mode[7:4] != committed[c][W_MODE][7:4]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Sweep rule of a sine-BOC channel: step inside the PCF half-width at the
    // pull-in kappa, and (COUNT - 1) steps covering 3 chips but under 4, so that each half
    // of the return is a legal code step
    function bit recovery_ok(longint m, logic [7:0] pull, logic [31:0] rec0);
      longint k, step, count;
      k = longint'(pull);
      step = longint'(rec0[15:0]);
      count = longint'(rec0[23:16]);
      if (m * step * (512 - k) >= (longint'(1) << 16) * (256 - k)) return 1'b0;
      if ((count - 1) * step < 3 * (longint'(1) << 16)) return 1'b0;
      if ((count - 1) * step >= 4 * (longint'(1) << 16)) return 1'b0;
      return 1'b1;
    endfunction

    function void do_commit(int unsigned c);
      bit bad;
      host_cmd_t cmd;
      bad = 1'b0;
      for (int w = 0; w < LP_CFG_WORDS; w++) begin
        if (!word_known[c][shadow_index(w)])
          notes.push_back($sformatf("COMMIT of channel %0d with word %0d unwritten", c, w));
        bad |= word_bad[c][shadow_index(w)];
      end
      if (busy[c]) begin
        refuse(c, CAUSE_BUSY);
        return;
      end
      if (bad) begin
        refuse(c, CAUSE_PARITY);
        return;
      end
      if (!config_ok(c)) begin
        refuse(c, CAUSE_CONFIG);
        return;
      end

      // Accept: new generation to engine and loop processor
      gen[c] = gen[c] + 1'b1;
      for (int w = 0; w < LP_CFG_WORDS; w++) committed[c][w] = words[c][shadow_index(w)];
      has_commit[c] = 1'b1;
      cause_known[c] = 1'b0;
      if (running[c]) begin
        busy[c] = 1'b1;
        busy_gen[c] = gen[c];
      end
      for (int w = 0; w < LP_CFG_WORDS; w++) lp.cfg_write(c, gen[c][0], w, committed[c][w]);
      cmd = '0;
      cmd.kind = CMD_CONFIG;
      cmd.slot = SLOT_W'(c % CHANNELS_PER_ENGINE);
      cmd.session = session[c];
      cmd.gen = gen[c];
      cmd.cfg = eng_cfg(committed[c]);
      if (channel_built(c)) eng[c / CHANNELS_PER_ENGINE].command(cmd);
    endfunction

    function void do_start(int unsigned c);
      bit bad;
      logic [31:0] start_block;
      logic [13:0] chip, echip;
      logic [7:0] ecount;
      logic [10:0] sec;
      eng_cfg_t cfg;
      host_cmd_t cmd;
      bad = 1'b0;
      for (int w = W_HO_START; w <= W_HO_COUNTS; w++) begin
        if (!word_known[c][w]) notes.push_back($sformatf("START of channel %0d with word %0d unwritten", c, w));
        bad |= word_bad[c][w];
      end
      start_block = words[c][W_HO_START];
      chip = words[c][W_HO_CHIP][13:0];
      echip = words[c][W_HO_CHIP][29:16];
      ecount = words[c][W_HO_COUNTS][7:0];
      sec = words[c][W_HO_COUNTS][26:16];
      if (!has_commit[c]) begin
        refuse(c, CAUSE_CONFIG);
        return;
      end
      cfg = eng_cfg(committed[c]);
      if (chip >= cfg.code_len || echip >= cfg.epoch_len || ecount >= cfg.integ_epochs ||
          (cfg.sec_len != 0 && 12'(sec) >= cfg.sec_len) || (cfg.sec_len == 0 && sec != 0)) begin
        refuse(c, CAUSE_CONFIG);
        return;
      end
      if (!block_before(fill_block(), start_block)) begin
        refuse(c, CAUSE_START_LATE);
        return;
      end
      if (bad) begin
        refuse(c, CAUSE_PARITY);
        return;
      end

      // Accept: new session
      session[c] = session[c] + 1'b1;
      running[c] = 1'b1;
      cause_known[c] = 1'b0;
      cmd = '0;
      cmd.kind = CMD_START;
      cmd.slot = SLOT_W'(c % CHANNELS_PER_ENGINE);
      cmd.session = session[c];
      cmd.gen = gen[c];
      cmd.cfg = cfg;
      cmd.init.carrier_phase = words[c][W_HO_PHASE];
      cmd.init.carrier_cycles = '0;
      cmd.init.carrier_rate = words[c][W_HO_CARR_RATE];
      cmd.init.code_chip = chip;
      cmd.init.code_frac = words[c][W_HO_FRAC];
      cmd.init.code_rate = words[c][W_HO_CODE_RATE];
      cmd.init.epoch_chip = echip;
      cmd.init.epoch_count = ecount;
      cmd.init.sec_index = sec;
      cmd.start_block = start_block;
      if (channel_built(c)) eng[c / CHANNELS_PER_ENGINE].command(cmd);
      lp.session(c, session[c], 1'b1, gen[c]);
      take_released();
    endfunction

    function void do_stop(int unsigned c);
      host_cmd_t cmd;
      session[c] = session[c] + 1'b1;
      running[c] = 1'b0;
      busy[c] = 1'b0;
      cause_known[c] = 1'b0;
      cmd = '0;
      cmd.kind = CMD_STOP;
      cmd.slot = SLOT_W'(c % CHANNELS_PER_ENGINE);
      cmd.session = session[c];
      cmd.gen = gen[c];
      if (channel_built(c)) eng[c / CHANNELS_PER_ENGINE].command(cmd);
      lp.session(c, session[c], 1'b0, gen[c]);
      take_released();
    endfunction

    // Channel stopped by an error
    function void error_stop(int unsigned c, cause_e why);
      session[c] = session[c] + 1'b1;
      running[c] = 1'b0;
      busy[c] = 1'b0;
      cause[c] = why;
      cause_known[c] = 1'b1;
      chan_event[c] = 1'b1;
      stop_block[c] = longint'(blocks_handed);
      if (why == CAUSE_PARITY) irq_sticky[IRQ_PARITY] = 1'b1;
      if (why == CAUSE_OVERRUN) irq_sticky[IRQ_OVERRUN] = 1'b1;
      lp.session(c, session[c], 1'b0, gen[c]);
      take_released();
    endfunction

    // Byte-strobe merge
    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] r;
      r = old;
      for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = data[8*b+:8];
      return r;
    endfunction

    function logic [31:0] strb_mask(logic [3:0] strb);
      logic [31:0] r;
      for (int b = 0; b < 4; b++) r[8*b+:8] = {8{strb[b]}};
      return r;
    endfunction

    // A write the block performs; returns the response
    function logic [1:0] write(logic [19:0] addr, logic [31:0] data, logic [3:0] strb);
      int unsigned a;
      a = int'(addr) & ~3;
      if (a < CHAN_BASE) return write_global(a, data, strb);
      if (a < CHAN_BASE + NUM_CHANNELS * CHAN_STRIDE) begin
        return write_chan((a - CHAN_BASE) / CHAN_STRIDE, ((a - CHAN_BASE) % CHAN_STRIDE) / 4, data, strb);
      end
      if (a >= MON_BASE && a < MON_BASE + NUM_CHANNELS * MON_STRIDE) begin
        return write_mon((a - MON_BASE) / MON_STRIDE, ((a - MON_BASE) % MON_STRIDE) / 4, data, strb);
      end
      if (a >= CODE_BASE && a < CODE_BASE + NUM_CHANNELS * CODE_STRIDE) begin
        return write_code((a - CODE_BASE) / CODE_STRIDE, ((a - CODE_BASE) % CODE_STRIDE) / 4, data, strb);
      end
      return RESP_SLVERR;
    endfunction

    function logic [1:0] write_global(int unsigned a, logic [31:0] data, logic [3:0] strb);
      logic [31:0] m, v;
      m = strb_mask(strb);
      case (a)
        REG_VERSION, REG_BUILD, REG_FILL_BLOCK, REG_RECORD_DROPS, REG_REFUSAL: ;
        REG_CONTROL: control = 2'(merge(32'(control), data, strb));
        REG_SAMPLE_COUNT_LO: begin
          if (!control[0]) sample_count = {sample_count[63:32], merge(sample_count[31:0], data, strb)};
        end
        REG_SAMPLE_COUNT_HI: begin
          if (!control[0]) sample_count = {merge(sample_count[63:32], data, strb), sample_count[31:0]};
        end
        REG_MEAS_PERIOD: begin
          v = merge(meas_period, data, strb);
          if (v >= 1 && v <= 511) return RESP_SLVERR;
          meas_period = v;
        end
        REG_MEAS_FIRST_LO: meas_first[31:0] = merge(meas_first[31:0], data, strb);
        REG_MEAS_FIRST_HI: meas_first[63:32] = merge(meas_first[63:32], data, strb);
        REG_MEAS_CONTROL: begin
          if (strb[0]) begin
            meas_enable = data[0];
            if (data[0]) meas_next = meas_first;
          end
        end
        REG_IRQ_STATUS: irq_sticky = irq_sticky & ~(data[4:1] & m[4:1]);
        REG_IRQ_ENABLE: irq_enable = 5'(merge(32'(irq_enable), data, strb));
        REG_CHAN_EVENT_LO: chan_event[31:0] = chan_event[31:0] & ~(data & m);
        REG_CHAN_EVENT_HI: chan_event[63:32] = chan_event[63:32] & ~(data & m);
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction

    function logic [1:0] write_chan(int unsigned c, int unsigned w, logic [31:0] data, logic [3:0] strb);
      if (w == W_LOCK_STATUS) return RESP_OKAY;
      if (w == W_COMMAND) begin
        if (!strb[0]) return RESP_OKAY;
        case (data[1:0])
          OP_COMMIT: do_commit(c);
          OP_START: do_start(c);
          OP_STOP: do_stop(c);
          default: ;
        endcase
        return RESP_OKAY;
      end
      if (w < CFG_WORDS && busy[c]) return RESP_SLVERR;
      shadow_write(c, w, data, strb);
      return RESP_OKAY;
    endfunction

    // Shadow word; an unwritten word merged with a partial strobe stays unknown
    function void shadow_write(int unsigned c, int unsigned i, logic [31:0] data, logic [3:0] strb);
      words[c][i] = merge(words[c][i], data, strb);
      if (strb == 4'hF) word_known[c][i] = 1'b1;
      word_bad[c][i] = control[1];
    endfunction

    // Monitor window: MON2, REC0, REC1 and MON3 are configuration words
    function logic [1:0] write_mon(int unsigned c, int unsigned w, logic [31:0] data, logic [3:0] strb);
      if (w >= MON_WORDS) return RESP_SLVERR;
      if (busy[c]) return RESP_SLVERR;
      shadow_write(c, CHAN_WORDS + w, data, strb);
      return RESP_OKAY;
    endfunction

    function logic [1:0] write_code(int unsigned c, int unsigned j, logic [31:0] data, logic [3:0] strb);
      int unsigned limit;
      limit = secondary_enable ? (SEC_BASE_WORD + SEC_WORDS) : CODE_WORDS;
      if (j >= limit) return RESP_SLVERR;
      if (strb != 4'hF) return RESP_SLVERR;
      code_mem[c * CODE_WINDOW_WORDS + j] = data;
      code_bad[c * CODE_WINDOW_WORDS + j] = control[1];
      if (channel_built(c)) eng[c / CHANNELS_PER_ENGINE].write_code(c % CHANNELS_PER_ENGINE, j, data, control[1]);
      return RESP_OKAY;
    endfunction

    // A read the block performs
    function read_exp_t read(logic [19:0] addr);
      int unsigned a;
      read_exp_t r;
      a = int'(addr) & ~3;
      r.data = '0;
      r.mask = '1;
      r.resp = RESP_OKAY;
      r.resp_known = 1'b1;
      if (a < CHAN_BASE) return read_global(a);
      if (a < CHAN_BASE + NUM_CHANNELS * CHAN_STRIDE)
        return read_chan((a - CHAN_BASE) / CHAN_STRIDE, ((a - CHAN_BASE) % CHAN_STRIDE) / 4);
      if (a >= MON_BASE && a < MON_BASE + NUM_CHANNELS * MON_STRIDE)
        return read_mon((a - MON_BASE) / MON_STRIDE, ((a - MON_BASE) % MON_STRIDE) / 4);
      if (a >= CODE_BASE && a < CODE_BASE + NUM_CHANNELS * CODE_STRIDE)
        return read_code((a - CODE_BASE) / CODE_STRIDE, ((a - CODE_BASE) % CODE_STRIDE) / 4);
      r.resp = RESP_SLVERR;
      return r;
    endfunction

    function read_exp_t read_global(int unsigned a);
      read_exp_t r;
      logic [63:0] pending;
      r.data = '0;
      r.mask = '1;
      r.resp = RESP_OKAY;
      r.resp_known = 1'b1;
      case (a)
        REG_VERSION: r.data = VERSION_VALUE;
        REG_BUILD: r.data = {22'd0, secondary_enable, vevl_enable, 8'(num_engines)};
        REG_CONTROL: begin
          r.data = 32'(control);
          r.mask = 32'h3;
        end
        REG_SAMPLE_COUNT_LO: begin
          r.data = sample_count[31:0];
          count_hi_latch = sample_count[63:32];
          if (!samples_quiet) r.mask = '0;
        end
        REG_SAMPLE_COUNT_HI: begin
          r.data = count_hi_latch;
          if (!samples_quiet) r.mask = '0;
        end
        REG_FILL_BLOCK: begin
          r.data = fill_block();
          if (!samples_quiet) r.mask = '0;
        end
        REG_MEAS_PERIOD: r.data = meas_period;
        REG_MEAS_FIRST_LO: r.data = meas_first[31:0];
        REG_MEAS_FIRST_HI: r.data = meas_first[63:32];
        REG_MEAS_CONTROL: begin
          r.data = 32'(meas_enable);
          r.mask = 32'h1;
        end
        REG_IRQ_STATUS: begin
          r.data = 32'(irq_status());
          r.mask = 32'h1F;
          if (!settled) r.mask = 32'h17;
          if (pending_stops() != '0) r.mask = 32'h10;
        end
        REG_IRQ_ENABLE: begin
          r.data = 32'(irq_enable);
          r.mask = 32'h1F;
        end
        REG_CHAN_EVENT_LO: begin
          pending = pending_stops();
          r.data = chan_event[31:0];
          r.mask = ~pending[31:0];
        end
        REG_CHAN_EVENT_HI: begin
          pending = pending_stops();
          r.data = chan_event[63:32];
          r.mask = ~pending[63:32];
        end
        REG_RECORD_DROPS: begin
          r.data = record_drops;
          if (!settled) r.mask = '0;
        end
        REG_REFUSAL: begin
          r.data = 32'(refusal);
          r.mask = 32'h0000_0F3F;
        end
        default: begin
          r.resp = RESP_SLVERR;
        end
      endcase
      return r;
    endfunction

    function read_exp_t read_chan(int unsigned c, int unsigned w);
      read_exp_t r;
      r.data = '0;
      r.mask = '1;
      r.resp = RESP_OKAY;
      r.resp_known = 1'b1;
      if (!channel_built(c)) begin
        r.mask = '0;
        r.resp_known = 1'b0;
        return r;
      end
      if (w == W_LOCK_STATUS) begin
        r.data = {lock[c].cn0, 12'd0, lock[c].recovery, lock[c].side_peak, lock[c].carrier_lock,
                  lock[c].code_lock};
        r.mask = settled ? 32'hFFFF_000F : 32'h0;
        return r;
      end
      if (w == W_COMMAND) begin
        r.data = {8'd0, session[c], 4'd0, gen[c], cause[c], 2'd0, busy[c], running[c]};
        r.mask = 32'h00FF_0F01;
        if (settled) r.mask[1] = 1'b1;
        if (cause_known[c]) r.mask[7:4] = 4'hF;
        if (stop_pending(c)) r.mask = 32'h0000_0F00;
        return r;
      end
      return read_shadow(c, w);
    endfunction

    function read_exp_t read_shadow(int unsigned c, int unsigned i);
      read_exp_t r;
      r.data = words[c][i];
      r.mask = '1;
      r.resp = RESP_OKAY;
      r.resp_known = 1'b1;
      if (!word_known[c][i]) r.mask = '0;
      if (!word_known[c][i] || word_bad[c][i]) r.resp_known = 1'b0;
      return r;
    endfunction

    function read_exp_t read_mon(int unsigned c, int unsigned w);
      read_exp_t r;
      r.data = '0;
      r.mask = '1;
      r.resp = RESP_SLVERR;
      r.resp_known = 1'b1;
      if (!channel_built(c)) begin
        r.mask = '0;
        r.resp_known = 1'b0;
        return r;
      end
      if (w >= MON_WORDS) return r;
      return read_shadow(c, CHAN_WORDS + w);
    endfunction

    function read_exp_t read_code(int unsigned c, int unsigned j);
      read_exp_t r;
      int unsigned limit;
      int key;
      r.data = '0;
      r.mask = '1;
      r.resp = RESP_OKAY;
      r.resp_known = 1'b1;
      limit = secondary_enable ? (SEC_BASE_WORD + SEC_WORDS) : CODE_WORDS;
      if (!channel_built(c)) begin
        r.mask = '0;
        r.resp_known = 1'b0;
        return r;
      end
      if (j >= limit) begin
        r.resp = RESP_SLVERR;
        return r;
      end
      key = c * CODE_WINDOW_WORDS + j;
      if (!code_mem.exists(key)) begin
        r.mask = '0;
        r.resp_known = 1'b0;
        return r;
      end
      r.data = code_mem[key];
      if (code_bad[key]) r.resp = RESP_SLVERR;
      return r;
    endfunction

    // One accepted sample, byte {q, i}; hands a block over after its 512th sample
    function void sample(logic [3:0] i, logic [3:0] q);
      int unsigned offset;
      longint xi, xq;
      offset = int'(sample_count % BLOCK_SAMPLES);
      block_samples[offset] = {q, i};
      xi = 2 * longint'($signed(i)) + 1;
      xq = 2 * longint'($signed(q)) + 1;
      block_power_sum += xi * xi + xq * xq;
      sample_count++;
      if (offset == BLOCK_SAMPLES - 1) begin
        handover(sample_count / BLOCK_SAMPLES - 1);
        block_power_sum = 0;
      end
    endfunction

    // Block hand-over: measurement sample, engines, loop processor and records
    function void handover(longint unsigned block);
      logic [31:0] tag;
      bit meas_valid;
      logic [SAMPLE_TAG_W-1:0] meas_tag;
      tag = 32'(block);

      // Input power average
      if (first_block) power_avg = block_power_sum * 256;
      else power_avg = power_avg + ((block_power_sum * 256 - power_avg) >>> 4);
      first_block = 1'b0;

      // Measurement sample of this block
      meas_valid = 1'b0;
      meas_tag = '0;
      if (meas_enable) begin
        if ((meas_next >> OFFSET_W) == block) begin
          meas_valid = 1'b1;
          meas_tag = {32'(meas_next >> OFFSET_W), 9'(meas_next % BLOCK_SAMPLES)};
        end
        if ((meas_next >> OFFSET_W) <= block) meas_next += longint'(meas_period);
      end

      // Engines, then the loop processor in engine order
      foreach (eng[e]) begin
        dump_rec_t recs[$];
        check_overrun(e);
        eng[e].process_block(tag, block_samples, meas_valid, meas_tag, POWER_W'(power_avg), recs);
        slots_last[e] = 0;
        foreach (eng[e].corr_samples[s]) if (eng[e].corr_samples[s] > 0) slots_last[e]++;
        foreach (recs[k]) consume(recs[k]);
        while (eng[e].events.size() > 0) begin
          eng_event_t evt;
          evt = eng[e].events.pop_front();
          if (evt.session == session[e * CHANNELS_PER_ENGINE + evt.slot])
            error_stop(e * CHANNELS_PER_ENGINE + evt.slot, evt.cause);
        end
      end
      blocks_handed++;
      settled = 1'b0;
      last_handover_at = now;
    endfunction

    // Overrun: this block is complete before the engine can have finished the last one.
    // Only clear cases are predicted; a completion inside the slot-length bounds is noted.
    function void check_overrun(int unsigned e);
      longint unsigned done_min, done_max;
      if (now == 0 || last_handover_at == 0 || slots_last[e] == 0) return;
      done_min = last_handover_at + slots_last[e] * SLOT_CYCLES_MIN;
      done_max = last_handover_at + slots_last[e] * SLOT_CYCLES_MAX + HANDOVER_MARGIN;
      if (now < done_min) begin
        overruns++;
        eng[e].overrun();
      end else if (now < done_max) begin
        notes.push_back($sformatf("engine %0d: block complete %0d cycles after the last, between %0d and %0d slots of %0d cycles",
                                  e, now - last_handover_at, slots_last[e], SLOT_CYCLES_MIN, SLOT_CYCLES_MAX));
      end
    endfunction

    // One engine record: expected on the dump bus, then through the loop processor
    function void consume(dump_rec_t rec);
      bit has_upd, has_stat, has_rec;
      nco_upd_t upd;
      lp_status_t stat;
      meas_rec_t mrec;
      int unsigned c;
      c = rec.channel;
      exp_dump[c].push_back(rec);
      if (rec.kind == REC_DUMP) n_dumps++;
      else n_markers++;
      if (rec.kind == REC_DUMP && lp.accepts(rec) && busy[c] && rec.gen == busy_gen[c]) busy[c] = 1'b0;
      lp.process(rec, has_upd, upd, has_stat, stat, has_rec, mrec);
      if (trace_lp && has_upd)
        $display("lp channel %0d sample %0d:%0d gen %0d: %s rate %08h crate %08h", c,
                 rec.sample[SAMPLE_TAG_W-1:OFFSET_W], rec.sample[OFFSET_W-1:0], rec.gen, lp.trace_string(),
                 upd.code_rate, upd.carrier_rate);
      if (has_upd) begin
        exp_upd[c].push_back(upd);
        eng[c / CHANNELS_PER_ENGINE].update(upd);
        n_updates++;
      end
      if (has_stat && keep_stat_log) begin
        stat_entry_t entry;
        entry.sample = rec.sample;
        entry.previous = lock[c];
        entry.current = stat;
        stat_log[c].push_back(entry);
      end
      if (has_stat) lock[c] = stat;
      if (has_rec) expect_record(mrec);
      take_released();
      if (has_stat && stat.failed) begin
        error_stop(c, CAUSE_RECOVERY_FAILED);
        stop_engine(c);
      end
    endfunction

    // The loop processor idles a channel: the engine stops it at its next context load
    function void stop_engine(int unsigned c);
      host_cmd_t cmd;
      cmd = '0;
      cmd.kind = CMD_STOP;
      cmd.slot = SLOT_W'(c % CHANNELS_PER_ENGINE);
      cmd.session = session[c];
      cmd.gen = gen[c];
      if (channel_built(c)) eng[c / CHANNELS_PER_ENGINE].command(cmd);
    endfunction

    function void expect_record(meas_rec_t mrec);
      exp_rec[mrec.channel].push_back(mrec);
      rec_order.push_back(mrec);
      n_records++;
    endfunction

    // Records the loop processor releases after the one of a call, in order
    function void take_released();
      while (lp.released.size() > 0) expect_record(lp.released.pop_front());
    endfunction

    // A record the stream dropped, as found by the scoreboard
    function void note_record_drop();
      if (record_drops != '1) record_drops++;
      irq_sticky[IRQ_RECORD_LOSS] = 1'b1;
    endfunction
  endclass

endpackage
