// Environment: sample driver, bus master, stream monitor, model and scoreboard

localparam int unsigned CYCLES_PER_SAMPLE = 10;

class acq_env;
  virtual spt_acq_tb_if vif;
  int unsigned     n_max;
  int unsigned     snap_samples;
  spt_acq_model    model;
  acq_synth        synth;
  acq_axil_master  axil;
  acq_stream_mon   mon;
  acq_scoreboard   sb;
  longint unsigned cycle;

  // Sample driver
  bit              sample_on;
  int unsigned     sample_period;
  int unsigned     sample_phase;
  longint unsigned accepted;
  bit              in_reset;
  int unsigned     reset_edges;
  // Log of accepted inputs since reset, when log_inputs is set
  bit              log_inputs;
  logic [3:0]      log_i[$];
  logic [3:0]      log_q[$];

  // Snapshot of the last completed capture
  int unsigned     snap_len;
  int unsigned     cap_rate;
  int unsigned     cap_shift;

  function new(virtual spt_acq_tb_if vif, int unsigned n_max, int unsigned snap_samples, longint unsigned seed);
    this.vif = vif;
    this.n_max = n_max;
    this.snap_samples = snap_samples;
    model = new(n_max, snap_samples);
    synth = new(seed);
    axil = new(vif);
    mon = new(vif);
    sb = new(model);
    sample_period = CYCLES_PER_SAMPLE;
  endfunction

  function void idle_pins();
    axil.idle();
    vif.sample_valid <= 1'b0;
    vif.sample_i <= '0;
    vif.sample_q <= '0;
    vif.tready <= 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      sb.now = cycle;
      step();
    end
  endtask

  // One clock edge: accept the sample that was presented, present the next
  function void step();
    if (!vif.rst_n) begin
      reset_edges++;
      if (!in_reset) begin
        in_reset = 1'b1;
        model.reset();
        sb.reset();
        mon.flush();
        accepted = 0;
        log_i.delete();
        log_q.delete();
      end
      check_reset_pins();
      synth.restart(0);
    end else begin
      in_reset = 1'b0;
      reset_edges = 0;
      if (vif.sample_valid) begin
        model.add_input(vif.sample_i, vif.sample_q);
        accepted++;
        if (log_inputs) begin
          log_i.push_back(vif.sample_i);
          log_q.push_back(vif.sample_q);
        end
        if (model.sample_count() != accepted || longint'(accepted) != synth.next_n)
          sb.fail($sformatf("testbench: %0d samples accepted, model counts %0d, synthesizer at %0d", accepted,
                            model.sample_count(), synth.next_n));
      end
    end
    mon.clock(cycle, reset_edges >= 2);
    // Stalls count against the job whose summary comes next
    while (mon.done.size() > 0) begin
      acq_beats_t rec;
      rec = mon.done.pop_front();
      sb.record(rec, mon.stall_seen, mon.done_cycle.pop_front());
      if (rec[0][63:56] == REC_TYPE_SUMMARY) mon.stall_seen = 1'b0;
    end
    drive_sample();
  endfunction

  // Outputs are registered, so the check starts on the second edge of a reset
  function void check_reset_pins();
    if (reset_edges < 2) return;
    if (vif.awready !== 1'b0 || vif.wready !== 1'b0 || vif.arready !== 1'b0 || vif.bvalid !== 1'b0 ||
        vif.rvalid !== 1'b0 || vif.tvalid !== 1'b0 || vif.irq !== 1'b0)
      sb.fail($sformatf("reset: ready %b%b%b valid %b%b%b irq %b, want all low", vif.awready, vif.wready,
                        vif.arready, vif.bvalid, vif.rvalid, vif.tvalid, vif.irq));
  endfunction

  function void drive_sample();
    logic [3:0] vi, vq;
    if (sample_on && sample_phase == 0) begin
      synth.next(vi, vq);
      vif.sample_valid <= 1'b1;
      vif.sample_i <= vi;
      vif.sample_q <= vq;
    end else begin
      vif.sample_valid <= 1'b0;
      vif.sample_i <= 4'($urandom);
      vif.sample_q <= 4'($urandom);
    end
    sample_phase = sample_phase + 1 >= sample_period ? 0 : sample_phase + 1;
  endfunction

  task wait_cycles(longint unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  task wait_samples(longint unsigned n);
    longint unsigned target;
    target = accepted + n;
    while (accepted < target) @(posedge vif.clk);
  endtask

  // Register access
  task wr(logic [17:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil.write(addr, data, strb, resp);
    sb.check(resp == RESP_OKAY, $sformatf("write %05h = %08h: response %b, want OKAY", addr, data, resp));
  endtask

  task wr_resp(logic [17:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    axil.write(addr, data, strb, resp);
  endtask

  task rd(logic [17:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(addr, data, resp);
    sb.check(resp == RESP_OKAY, $sformatf("read %05h: response %b, want OKAY", addr, resp));
  endtask

  task rd_expect(logic [17:0] addr, logic [31:0] want, string what, logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    sb.check((data & mask) === (want & mask), $sformatf("%s (%05h): read %08h, want %08h under mask %08h", what,
                                                        addr, data, want, mask));
  endtask

  task status(output logic [31:0] data);
    rd(REG_STATUS, data);
  endtask

  task irq_status(output logic [31:0] data);
    rd(REG_IRQ_STATUS, data);
  endtask

  task clear_irq(logic [31:0] bits = 32'h1F);
    wr(REG_IRQ_STATUS, bits);
  endtask

  // One command; returns the refusal seen through IRQ REFUSED and STATUS
  task command(int unsigned bits, output refuse_e cause);
    logic [31:0] irq_bits, st;
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_REFUSED);
    wr(REG_CMD, bits);
    rd(REG_IRQ_STATUS, irq_bits);
    cause = REFUSE_NONE;
    if (irq_bits[IRQ_REFUSED]) begin
      rd(REG_STATUS, st);
      cause = refuse_e'(st[11:8]);
      if (cause == REFUSE_NONE) sb.fail("REFUSED raised with cause 0 in STATUS");
    end
  endtask

  task command_expect(int unsigned bits, refuse_e want, string what);
    refuse_e cause;
    command(bits, cause);
    sb.check(cause == want, $sformatf("%s: refusal %s, want %s", what, cause.name(), want.name()));
  endtask

  // Capture settings and the command
  task set_capture(int unsigned len, int unsigned rate, int unsigned shift, bit timed = 1'b0,
                   longint unsigned at = 0, int unsigned pwr_log = 10);
    wr(REG_CAP_RATE, rate);
    wr(REG_CAP_LEN, len);
    wr(REG_CAP_AT_LO, at[31:0]);
    wr(REG_CAP_AT_HI, at[63:32]);
    wr(REG_CAP_CTRL, {19'd0, 5'(pwr_log), 1'b0, 3'(shift), 3'b000, timed});
    cap_rate = rate;
    cap_shift = shift;
  endtask

  task start_capture(int unsigned len, int unsigned rate, int unsigned shift, bit timed = 1'b0,
                     longint unsigned at = 0);
    set_capture(len, rate, shift, timed, at);
    command_expect(32'(1) << CMD_CAPTURE, REFUSE_NONE, "CAPTURE");
    snap_len = len;
  endtask

  // Wait for CAPTURE_DONE, then give the snapshot to the model
  task finish_capture(longint unsigned limit = 50_000_000);
    logic [31:0] data, lo, hi, len;
    longint unsigned start;
    longint unsigned t0;
    t0 = cycle;
    do begin
      wait_cycles(64);
      rd(REG_IRQ_STATUS, data);
    end while (!data[IRQ_CAPTURE_DONE] && cycle - t0 < limit);
    sb.check(data[IRQ_CAPTURE_DONE], "capture did not end");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_CAPTURE_DONE);
    rd(REG_CAP_START_LO, lo);
    rd(REG_CAP_START_HI, hi);
    rd(REG_SNAP_LEN, len);
    rd(REG_STATUS, data);
    start = {hi, lo};
    sb.check(len == snap_len, $sformatf("SNAP_LEN %0d after a capture of %0d", len, snap_len));
    sb.check(data[1] && !data[0], $sformatf("STATUS %08h after the capture, want SNAP_VALID and not CAPTURE_BUSY", data));
    model.capture(start, snap_len, cap_rate, cap_shift);
    sb.snap_start = start;
    $display("[cycle %0d] capture done: CAP_START %0d, %0d outputs, model counts %0d samples", cycle, start,
             snap_len, model.sample_count());
  endtask

  task capture(int unsigned len, int unsigned rate, int unsigned shift, bit timed = 1'b0, longint unsigned at = 0);
    start_capture(len, rate, shift, timed, at);
    finish_capture();
  endtask

  // Snapshot words through the window against the model, every word or a sample of them
  task check_snapshot(int unsigned len, int unsigned every = 1);
    int unsigned bad;
    bad = 0;
    for (int unsigned w = 0; w < len / 4; w += every) begin
      logic [31:0] data;
      rd(SNAP_WINDOW_BASE + 18'(4 * w), data);
      if (data !== model.snapshot_word(w)) begin
        bad++;
        if (bad <= 8) sb.fail($sformatf("snapshot word %0d: read %08h, model %08h", w, data, model.snapshot_word(w)));
      end
      sb.checks++;
    end
    if (bad > 8) sb.fail($sformatf("snapshot: %0d words differ", bad));
    $display("[cycle %0d] snapshot: %0d words checked every %0d, %0d differ", cycle, len / 4, every, bad);
  endtask

  // Code bank load, through the window and into the model
  task load_code(int bank, acq_sig s);
    for (int j = 0; j < (s.code_len + 31) / 32; j++) begin
      wr(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * j), s.code_word(j));
      model.write_code(bank, j, s.code_word(j));
    end
  endtask

  task write_code_word(int bank, int word, logic [31:0] data);
    wr(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), data);
    model.write_code(bank, word, data);
  endtask

  task write_job(acq_job_cfg c);
    wr(REG_JOB_CODE, c.reg_code());
    wr(REG_JOB_STEP, c.code_step);
    wr(REG_JOB_SIZE, c.reg_size());
    wr(REG_JOB_F0, c.f0);
    wr(REG_JOB_DF, c.df);
    wr(REG_JOB_DRIFT0, c.drift0);
    wr(REG_JOB_DRIFT_STEP, c.drift_step);
    wr(REG_JOB_SCALE_FWD, c.reg_scale_fwd());
    wr(REG_JOB_SCALE_INV, c.reg_scale_inv());
    wr(REG_JOB_DETECT, c.reg_detect());
    wr(REG_JOB_TAG, {16'h0000, c.tag});
  endtask

  // Write a job and START it; the scoreboard expects it when it is accepted
  task start_job(acq_job_cfg c, logic [3:0] causes = CAUSES_DONE, int truth_cell = -1, int truth_bin = 0,
                 refuse_e want = REFUSE_NONE);
    refuse_e cause;
    write_job(c);
    if (want == REFUSE_NONE) sb.expect_job(c, causes, truth_cell, truth_bin);
    command(32'(1) << CMD_START, cause);
    sb.check(cause == want, $sformatf("START of tag %04h: refusal %s, want %s", c.tag, cause.name(), want.name()));
    $display("[cycle %0d] START %s: %s", cycle, c.describe(), cause.name());
  endtask

  // Wait until n summaries have arrived since the count given, then compare
  task wait_summaries(int unsigned target, longint unsigned limit = 20_000_000);
    longint unsigned t0;
    t0 = cycle;
    while (sb.summaries < target && cycle - t0 < limit) begin
      logic [31:0] st, bin;
      wait_cycles(20_000);
      rd(REG_STATUS, st);
      rd(REG_BIN_STATUS, bin);
      $display("[cycle %0d] waiting for summary %0d: STATUS %08h BIN_STATUS %0d, %0d bin records so far", cycle,
               target, st, bin, sb.bin_records);
      if (cycle - t0 > 200_000 && st[5:4] == 0 && sb.summaries < target) begin
        sb.fail($sformatf("no job queued or running and %0d of %0d summaries", sb.summaries, target));
        break;
      end
    end
    sb.check(sb.summaries >= target, $sformatf("%0d summaries after %0d cycles, want %0d", sb.summaries, limit,
                                              target));
    sb.compare_pending();
  endtask

  task wait_idle(longint unsigned limit = 20_000_000);
    logic [31:0] st;
    longint unsigned t0;
    t0 = cycle;
    do begin
      wait_cycles(32);
      rd(REG_STATUS, st);
    end while (st[5:4] != 0 && cycle - t0 < limit);
    sb.check(st[5:4] == 0, $sformatf("jobs still queued after %0d cycles, STATUS %08h", limit, st));
  endtask

  // Reset for a number of cycles, then release with the samples that the test chose
  task reset_dut(int unsigned cycles = 8);
    vif.rst_n <= 1'b0;
    wait_cycles(cycles);
    vif.rst_n <= 1'b1;
    snap_len = 0;
  endtask
endclass
