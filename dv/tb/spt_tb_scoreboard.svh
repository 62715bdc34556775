// Scoreboard: expected against seen, per channel and in order

// Truth of a channel's signal, for checks on its records
class spt_truth;
  virtual function bit boc();
    return 1'b0;
  endfunction

  virtual function real code_error(meas_rec_t r);
    return 0.0;
  endfunction

  virtual function real pcf_half_width(int unsigned k);
    return 0.0;
  endfunction
endclass

class spt_scoreboard;
  spt_model model;
  int unsigned errors;
  int unsigned print_limit;
  bit          first_reported;

  // Record loss is legal only where a test stalls the stream
  bit          allow_loss;
  int unsigned drops;
  int unsigned kept_before_first_drop;

  // Seen history, for the tests' own checks
  meas_rec_t   seen_rec[NUM_CHANNELS][$];
  logic [SAMPLE_TAG_W-1:0] seen_dump_tags[NUM_CHANNELS][$];
  dump_rec_t   seen_recs[NUM_CHANNELS][$];
  longint unsigned seen_cycles[NUM_CHANNELS][$];
  longint unsigned now;
  nco_upd_t    seen_upds[NUM_CHANNELS][$];
  int unsigned n_dumps;
  int unsigned n_updates;
  int unsigned n_records;
  int unsigned n_reads;
  int unsigned n_writes;

  // Sine-BOC channels with a known truth: lock is never reported off the main
  // peak without the side-peak flag
  spt_truth    truth[int unsigned];
  int unsigned peak_checked;
  int unsigned peak_off;
  int unsigned peak_off_flagged;
  int unsigned peak_exceptions;
  int unsigned peak_exceptions_recovery;

  // A host session event that reaches the loop processor within race_cycles of a
  // record's transfer on dump_bus may drop that record whole. Tests that issue such
  // events call watch_sessions() every cycle. The event is timed at the model's
  // write, which is never after the block sees it, so the window can only be wider
  // than the block's by the write's path into the loop processor.
  int unsigned race_cycles;
  bit          watching;
  logic [SESSION_W-1:0] watched_session[NUM_CHANNELS];
  bit          optional_rec[string];
  bit          optional_upd[string];
  logic [15:0] loose_rec[string];
  bit          loose_kappa[NUM_CHANNELS];
  bit          loose_slip[NUM_CHANNELS];
  int unsigned session_events;
  int unsigned races;
  int unsigned optional_kept;
  int unsigned optional_dropped;

  function new(spt_model model);
    this.model = model;
    print_limit = 12;
    race_cycles = 400;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= print_limit) begin
      if (!first_reported) $error("FIRST MISMATCH: %s", msg);
      else $error("MISMATCH: %s", msg);
    end
    first_reported = 1'b1;
  endfunction

  // Forget expectations and history at reset
  function void flush();
    foreach (seen_rec[c]) begin
      seen_rec[c].delete();
      seen_dump_tags[c].delete();
      seen_recs[c].delete();
      seen_cycles[c].delete();
      seen_upds[c].delete();
      loose_kappa[c] = 1'b0;
      loose_slip[c] = 1'b0;
    end
    optional_rec.delete();
    optional_upd.delete();
    loose_rec.delete();
    watching = 1'b0;
  endfunction

  function string tag_str(logic [SAMPLE_TAG_W-1:0] tag);
    return $sformatf("%0d:%0d", tag[SAMPLE_TAG_W-1:OFFSET_W], tag[OFFSET_W-1:0]);
  endfunction

  function string rec_key(int unsigned c, logic [SAMPLE_TAG_W-1:0] sample);
    return $sformatf("%0d:%h", c, sample);
  endfunction

  function string upd_key(int unsigned c, logic [SESSION_W-1:0] session, logic [31:0] apply_block);
    return $sformatf("%0d:%0d:%h", c, session, apply_block);
  endfunction

  // Start following host session events from the model's current sessions
  function void start_watch();
    watching = 1'b1;
    foreach (watched_session[c]) watched_session[c] = model.session[c];
  endfunction

  // Once a cycle: a session change by START or STOP since the last call is an event
  // now. A stop by an error comes from the block itself and races nothing.
  function void watch_sessions();
    if (!watching) return;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (model.session[c] == watched_session[c]) continue;
      watched_session[c] = model.session[c];
      if (!model.cause_known[c]) mark_race(c);
    end
  endfunction

  // Outputs of a channel's records transferred at most race_cycles ago become
  // optional. A dropped dump would move the window flags of records not yet out,
  // the kappa carried into the new session and the slip bit.
  function void mark_race(int unsigned c);
    bit dump_in_race;
    session_events++;
    dump_in_race = 1'b0;
    for (int k = seen_recs[c].size() - 1; k >= 0; k--) begin
      if (now - seen_cycles[c][k] > longint'(race_cycles)) break;
      dump_in_race |= mark_optional(c, seen_recs[c][k]);
      races++;
    end

    // The model runs a block's slots and loop processor at its hand-over, so it
    // has already taken records that the engine transfers after this event. The
    // loop processor judges those against the new session and drops them, or
    // keeps them while the write is still on its way in.
    foreach (model.exp_dump[c][k]) dump_in_race |= mark_optional(c, model.exp_dump[c][k]);
    if (!dump_in_race) return;
    for (int i = 0; i < model.exp_rec[c].size(); i++) begin
      string key;
      key = rec_key(c, model.exp_rec[c][i].sample);
      if (!loose_rec.exists(key)) loose_rec[key] = '0;
      loose_rec[key][FLAG_CODE_LOCK] = 1'b1;
      loose_rec[key][FLAG_SIDE_PEAK] = 1'b1;
    end
    loose_kappa[c] = 1'b1;
    loose_slip[c] = 1'b1;
  endfunction

  // Make the output of one record optional; true for a dump
  function bit mark_optional(int unsigned c, dump_rec_t rec);
    if (rec.kind == REC_DUMP) begin
      optional_upd[upd_key(c, rec.session, rec.sample[SAMPLE_TAG_W-1:OFFSET_W] + 32'd2)] = 1'b1;
      return 1'b1;
    end
    optional_rec[rec_key(c, rec.sample)] = 1'b1;
    return 1'b0;
  endfunction

  // Kappa stays loose up to the new session's first dump, the slip bit up to its next record
  function void follow_loose(dump_rec_t rec);
    int unsigned c;
    string key;
    c = rec.channel;
    if (!(loose_kappa[c] || loose_slip[c])) return;
    if (rec.session != model.session[c] || !model.running[c]) return;
    if (rec.kind == REC_DUMP) begin
      loose_kappa[c] = 1'b0;
      return;
    end
    key = rec_key(c, rec.sample);
    if (!loose_rec.exists(key)) loose_rec[key] = '0;
    if (loose_kappa[c]) loose_rec[key][15:8] = 8'hFF;
    if (loose_slip[c]) loose_rec[key][FLAG_CYCLE_SLIP] = 1'b1;
    loose_slip[c] = 1'b0;
  endfunction

  function bit upd_optional(int unsigned c, nco_upd_t upd);
    return optional_upd.exists(upd_key(c, upd.session, upd.apply_block));
  endfunction

  function bit rec_optional(meas_rec_t r);
    return optional_rec.exists(rec_key(r.channel, r.sample));
  endfunction

  // Dump bus of engine e
  function void dump_seen(int e, dump_rec_t rec);
    int unsigned c;
    dump_rec_t exp;
    string d;
    c = rec.channel;
    n_dumps++;
    if (c / CHANNELS_PER_ENGINE != e) begin
      fail($sformatf("dump_bus[%0d] carries channel %0d at %s", e, c, tag_str(rec.sample)));
      return;
    end
    if (rec.kind == REC_DUMP) seen_dump_tags[c].push_back(rec.sample);
    seen_recs[c].push_back(rec);
    seen_cycles[c].push_back(now);
    if (watching) follow_loose(rec);
    if (model.exp_dump[c].size() == 0) begin
      fail($sformatf("dump_bus[%0d] channel %0d sample %s kind %0d session %0d: no record expected",
                     e, c, tag_str(rec.sample), rec.kind, rec.session));
      return;
    end
    exp = model.exp_dump[c].pop_front();
    d = diff_dump(exp, rec);
    if (d != "") fail($sformatf("dump_bus[%0d] channel %0d sample %s (expected %s %s):%s", e, c,
                                tag_str(rec.sample), exp.kind == REC_DUMP ? "dump" : "marker",
                                tag_str(exp.sample), d));
  endfunction

  // Update bus of engine e
  function void upd_seen(int e, nco_upd_t upd);
    int unsigned c;
    nco_upd_t exp;
    string d;
    c = e * CHANNELS_PER_ENGINE + upd.slot;
    n_updates++;
    seen_upds[c].push_back(upd);
    while (model.exp_upd[c].size() > 0 && upd_optional(c, model.exp_upd[c][0]) &&
           diff_upd(model.exp_upd[c][0], upd) != "") begin
      void'(model.exp_upd[c].pop_front());
      optional_dropped++;
    end
    if (model.exp_upd[c].size() == 0) begin
      fail($sformatf("upd_bus[%0d] channel %0d apply block %0d session %0d: no update expected",
                     e, c, upd.apply_block, upd.session));
      return;
    end
    exp = model.exp_upd[c].pop_front();
    if (upd_optional(c, exp)) optional_kept++;
    d = diff_upd(exp, upd);
    if (d != "") fail($sformatf("upd_bus[%0d] channel %0d apply block %0d:%s", e, c, exp.apply_block, d));
  endfunction

  // Whole stream record
  function void record_seen(rec_beats_t beats);
    meas_rec_t got, exp;
    logic [3:0] kind;
    logic [63:0] unused;
    logic [15:0] flag_mask;
    int unsigned c;
    int unsigned skipped;
    bit expect_loss_flag;
    string d;
    parse_record(beats, got, kind, unused);
    c = got.channel;
    n_records++;
    if (kind != REC_TYPE_MEAS) fail($sformatf("record type %0d, want %0d", kind, REC_TYPE_MEAS));
    if (unused != 0) fail($sformatf("record channel %0d: unlisted bits set (%h)", c, unused));

    // Records lost in the stream, in the order the loop processor wrote them
    skipped = 0;
    expect_loss_flag = 1'b0;
    if (allow_loss) begin
      while (model.rec_order.size() > 0 &&
             !(model.rec_order[0].channel == got.channel && model.rec_order[0].sample == got.sample)) begin
        meas_rec_t lost;
        lost = model.rec_order.pop_front();
        if (rec_optional(lost)) continue;
        if (model.exp_rec[lost.channel].size() > 0) void'(model.exp_rec[lost.channel].pop_front());
        skipped++;
        if (drops == 0) kept_before_first_drop = n_records - 1;
        drops++;
        model.note_record_drop();
      end
      if (model.rec_order.size() > 0) void'(model.rec_order.pop_front());
      expect_loss_flag = skipped > 0;
    end else begin
      model.rec_order.delete();
    end

    while (model.exp_rec[c].size() > 0 && rec_optional(model.exp_rec[c][0]) &&
           model.exp_rec[c][0].sample != got.sample) begin
      void'(model.exp_rec[c].pop_front());
      optional_dropped++;
    end
    if (model.exp_rec[c].size() == 0) begin
      fail($sformatf("stream record channel %0d sample %s: no record expected", c, tag_str(got.sample)));
      return;
    end
    exp = model.exp_rec[c].pop_front();
    exp.flags[FLAG_RECORD_LOSS] = expect_loss_flag;
    flag_mask = '1;
    if (rec_optional(exp)) optional_kept++;
    if (loose_rec.exists(rec_key(c, exp.sample))) flag_mask = ~loose_rec[rec_key(c, exp.sample)];
    d = diff_meas(exp, got, flag_mask);
    if (d != "") fail($sformatf("stream record channel %0d sample %s:%s", c, tag_str(exp.sample), d));
    seen_rec[c].push_back(got);
    check_main_peak(got);
  endfunction

  // True code error of a record against the PCF half-width at its kappa
  function void check_main_peak(meas_rec_t r);
    spt_truth ch;
    real error, width;
    if (!truth.exists(r.channel)) return;
    ch = truth[r.channel];
    if (!ch.boc()) return;
    error = ch.code_error(r);
    if (error < 0.0) error = -error;
    width = ch.pcf_half_width(r.flags[15:8]);
    peak_checked++;
    if (error <= width) return;
    peak_off++;
    if (r.flags[FLAG_SIDE_PEAK]) begin
      peak_off_flagged++;
    end else if (r.flags[FLAG_CODE_LOCK]) begin
      peak_exceptions++;
      if (r.flags[FLAG_RECOVERY]) peak_exceptions_recovery++;
      fail($sformatf("record channel %0d sample %s: code lock without the side-peak flag, true code error %0.4f chip beyond the half-width %0.4f (kappa %0d, flags %04h%s)",
                     r.channel, tag_str(r.sample), ch.code_error(r), width, r.flags[15:8], r.flags,
                     r.flags[FLAG_RECOVERY] ? ", in recovery" : ""));
    end
  endfunction

  // Every expected transaction has been seen; optional ones may be missing
  function void check_drained();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = model.exp_upd[c].size() - 1; i >= 0; i--)
        if (upd_optional(c, model.exp_upd[c][i])) begin
          model.exp_upd[c].delete(i);
          optional_dropped++;
        end
      for (int i = model.exp_rec[c].size() - 1; i >= 0; i--)
        if (rec_optional(model.exp_rec[c][i])) begin
          model.exp_rec[c].delete(i);
          optional_dropped++;
        end
      if (model.exp_dump[c].size() != 0)
        fail($sformatf("channel %0d: %0d dump-bus records never seen, first at %s", c,
                       model.exp_dump[c].size(), tag_str(model.exp_dump[c][0].sample)));
      if (model.exp_upd[c].size() != 0)
        fail($sformatf("channel %0d: %0d updates never seen, first for block %0d", c,
                       model.exp_upd[c].size(), model.exp_upd[c][0].apply_block));
      if (model.exp_rec[c].size() != 0)
        fail($sformatf("channel %0d: %0d stream records never seen, first at %s", c,
                       model.exp_rec[c].size(), tag_str(model.exp_rec[c][0].sample)));
    end
  endfunction
endclass
