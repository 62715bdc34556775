// Scoreboard: records and summaries against the model, found cell against the truth

// Allowed summary causes, one bit a cause
localparam logic [3:0] CAUSES_DONE = 4'b0001;
localparam logic [3:0] CAUSES_ABORTED = 4'b0010;
localparam logic [3:0] CAUSES_PARITY = 4'b0100;
localparam logic [3:0] CAUSES_CANCELLED = 4'b1000;

class acq_expect;
  acq_job_cfg cfg;
  logic [3:0] causes;
  // Truth of the strongest signal, cell -1 for none
  int         truth_cell;
  int         truth_bin;
endclass

class acq_result;
  acq_job_cfg  cfg;
  logic [63:0] beats[$];
  end_cause_e  cause;
  int unsigned bin_total;
  int unsigned best_bin;
  int unsigned best_cell;
  longint unsigned cycles;
  bit          stalled;
  longint unsigned done_cycle;
endclass

class acq_scoreboard;
  spt_acq_model model;
  int unsigned  errors;
  int unsigned  checks;
  longint unsigned now;
  // Count of the first input sample of the snapshot that jobs read
  longint unsigned snap_start;
  acq_expect    expected[$];
  acq_result    results[$];
  // Records since the last summary
  logic [63:0]  open_beats[$];
  // Whole jobs seen on the stream and not yet compared
  acq_result    pending[$];
  int unsigned  summaries;
  int unsigned  bin_records;

  function new(spt_acq_model model);
    this.model = model;
  endfunction

  function void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR %s", now, msg);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function void reset();
    expected.delete();
    open_beats.delete();
    pending.delete();
  endfunction

  function void expect_job(acq_job_cfg cfg, logic [3:0] causes, int truth_cell = -1, int truth_bin = 0);
    acq_expect e;
    e = new();
    e.cfg = cfg.copy();
    e.causes = causes;
    e.truth_cell = truth_cell;
    e.truth_bin = truth_bin;
    expected.push_back(e);
  endfunction

  // One record from the stream
  function void record(acq_beats_t rec, bit stalled, longint unsigned cycle);
    logic [7:0] kind;
    kind = rec[0][63:56];
    if (kind == REC_TYPE_BIN) begin
      foreach (rec[k]) open_beats.push_back(rec[k]);
      bin_records++;
    end else if (kind == REC_TYPE_SUMMARY) begin
      acq_result r;
      r = new();
      r.beats = open_beats;
      foreach (rec[k]) r.beats.push_back(rec[k]);
      r.bin_total = open_beats.size() / RECORD_BEATS;
      r.cause = end_cause_e'(rec[0][55:48]);
      r.cycles = rec[2][63:32];
      r.best_bin = rec[0][31:16];
      r.best_cell = rec[3][31:16];
      r.stalled = stalled;
      r.done_cycle = cycle;
      open_beats.delete();
      pending.push_back(r);
      summaries++;
      $display("[cycle %0d] summary: tag %04h cause %0d bins %0d best bin %0d cell %0d max %0d cycles %0d", cycle,
               rec[0][47:32], rec[0][55:48], r.bin_total, r.best_bin, r.best_cell, rec[2][31:0], r.cycles);
    end else begin
      fail($sformatf("stream: record of unknown type %02h: %016h", kind, rec[0]));
    end
  endfunction

  function int circular_distance(int a, int b, int n);
    int d;
    d = a - b;
    d = d % n;
    if (d < 0) d += n;
    return d > n / 2 ? n - d : d;
  endfunction

  // Compare every pending job with the model; the snapshot must be in the model
  function void compare_pending();
    while (pending.size() > 0) begin
      acq_result r;
      acq_expect e;
      logic [63:0] want[$];
      job_t job;
      int unsigned f, l;
      r = pending.pop_front();
      if (expected.size() == 0) begin
        fail($sformatf("stream: summary of tag %04h with no job expected", r.beats[r.beats.size() - 5][47:32]));
        continue;
      end
      e = expected.pop_front();
      r.cfg = e.cfg;
      job = e.cfg.to_job();
      check(r.beats[r.beats.size() - 5][47:32] == e.cfg.tag,
            $sformatf("summary tag %04h, want %04h", r.beats[r.beats.size() - 5][47:32], e.cfg.tag));
      check(int'(r.cause) < 4 && e.causes[int'(r.cause) % 4],
            $sformatf("tag %04h: cause %0d, allowed %04b", e.cfg.tag, r.cause, e.causes));
      if (r.cause == CAUSE_DONE)
        check(r.bin_total == e.cfg.bin_count, $sformatf("tag %04h: %0d bins recorded, want %0d", e.cfg.tag, r.bin_total, e.cfg.bin_count));
      if (r.cause == CAUSE_CANCELLED || r.cause == CAUSE_PARITY)
        check(r.bin_total == 0, $sformatf("tag %04h: %0d bins recorded with cause %0d", e.cfg.tag, r.bin_total, r.cause));
      check(r.bin_total <= e.cfg.bin_count, $sformatf("tag %04h: %0d bins recorded of %0d", e.cfg.tag, r.bin_total, e.cfg.bin_count));
      if (int'(r.cause) > 3) begin
        results.push_back(r);
        continue;
      end

      // Bit for bit against the model
      model.job_beats(job, snap_start, r.bin_total, r.cause, want);
      check(want.size() == r.beats.size(),
            $sformatf("tag %04h: %0d beats seen, model gives %0d", e.cfg.tag, r.beats.size(), want.size()));
      for (int k = 0; k < r.beats.size() && k < want.size(); k++) begin
        logic [63:0] mask;
        mask = '1;
        if (k >= int'(r.bin_total) * RECORD_BEATS) mask = spt_acq_model::summary_mask(k % RECORD_BEATS, r.cause);
        checks++;
        if ((r.beats[k] & mask) !== (want[k] & mask)) begin
          fail($sformatf("tag %04h %s %0d beat %0d: seen %016h, model %016h", e.cfg.tag,
                         k / 5 < r.bin_total ? "bin" : "summary", k / 5, k % 5, r.beats[k], want[k]));
        end
      end

      // Cycles against the bound of Timing when the stream was never held
      f = e.cfg.bin_count * e.cfg.blocks;
      l = e.cfg.l();
      if (r.cause == CAUSE_DONE) begin
        check(r.cycles >= longint'(f + 1) * l,
              $sformatf("tag %04h: %0d cycles, fewer than the (F + 1) L = %0d points of the forward FFT", e.cfg.tag,
                        r.cycles, longint'(f + 1) * l));
        if (!r.stalled)
          check(r.cycles <= longint'(f + 1) * l + 3 * l + 2000,
                $sformatf("tag %04h: %0d cycles, bound (F + 1) L + 3 L + 2000 = %0d", e.cfg.tag, r.cycles,
                          longint'(f + 1) * l + 3 * l + 2000));
      end

      // Found cell and bin against the truth
      if (e.truth_cell >= 0 && r.cause == CAUSE_DONE) begin
        int cd, bd;
        cd = circular_distance(int'(r.best_cell), e.truth_cell, e.cfg.n());
        bd = int'(r.best_bin) - e.truth_bin;
        $display("[cycle %0d] truth: tag %04h cell %0d bin %0d, found cell %0d bin %0d", now, e.cfg.tag,
                 e.truth_cell, e.truth_bin, r.best_cell, r.best_bin);
        if (cd > 1 || bd < -1 || bd > 1)
          for (int b = 0; b < int'(r.bin_total); b++)
            $display("[cycle %0d] tag %04h bin %0d: max %0d at cell %0d, second %0d at cell %0d, mean %0d", now,
                     e.cfg.tag, b, r.beats[5 * b + 1][31:0], r.beats[5 * b][15:0], r.beats[5 * b + 3][63:32],
                     r.beats[5 * b + 4][63:48], r.beats[5 * b + 3][31:0]);
        check(cd <= 1 && bd >= -1 && bd <= 1,
              $sformatf("tag %04h: found cell %0d bin %0d, truth cell %0d bin %0d", e.cfg.tag, r.best_cell,
                        r.best_bin, e.truth_cell, e.truth_bin));
      end
      results.push_back(r);
    end
  endfunction
endclass
