// Queue, command, backpressure, parity, bank and reset tests

class acq_test_ctl extends acq_test;
  int unsigned rate;
  acq_sig main;
  int chip_cell;
  real doppler;

  function new(acq_env env, string name);
    super.new(env, name);
    rate = RATE_MIN;
    max_cycles = 8_000_000;
  endfunction

  // A scene of 1023-chip codes and a snapshot of len outputs
  task prepare(int unsigned len);
    acq_job_cfg c;
    longint unsigned at;
    c = new_cfg(511, 0, 10, 1'b0, 1, 1);
    env.synth.sigs.delete();
    at = env.accepted + 3000;
    chip_cell = $urandom_range(0, 50);
    doppler = -3000.0 + 6000.0 * env.synth.rng.uniform();
    main = add_scene(c, rate, at, chip_cell, 0.0, doppler, 50.0, 0, 2);
    capture_scene(c, rate, len, main, at);
  endtask

  function acq_job_cfg job(bit padded, int blocks, int bin_count);
    acq_job_cfg c;
    c = new_cfg(511, 0, 10, padded, blocks, bin_count);
    set_bins(c, rate, doppler, bin_count / 2, 1000.0);
    return c;
  endfunction

  task wait_bin(int unsigned bin, longint unsigned limit = 2_000_000);
    logic [31:0] data;
    longint unsigned t0;
    t0 = env.cycle;
    do begin
      env.rd(REG_BIN_STATUS, data);
    end while (data[9:0] < bin && env.cycle - t0 < limit);
    check(data[9:0] >= bin, $sformatf("BIN_STATUS %0d after %0d cycles, want %0d", data[9:0], limit, bin));
  endtask

  task run();
    bring_up(1);
    case (name)
      "queue": run_queue();
      "abort": run_abort();
      "backpressure": run_backpressure();
      "parity": run_parity();
      "bank_swap": run_bank_swap();
      "reset_midjob": run_reset();
      "throughput": run_throughput();
      default: check(1'b0, {"no control variant ", name});
    endcase
  endtask

  task run_queue();
    acq_job_cfg c, bad;
    logic [31:0] st;
    int unsigned target;

    // No snapshot
    c = job(1'b0, 1, 1);
    env.start_job(c, CAUSES_DONE, -1, 0, REFUSE_NO_SNAPSHOT);
    prepare(2048);

    // Every CONFIG rule
    note("CONFIG refusals");
    for (int rule = 0; rule < 12; rule++) begin
      bad = job(1'b0, 2, 2);
      case (rule)
        0: bad.m = 1;
        1: bad.m = 14;
        2: bad.code_len = 0;
        3: bad.code_len = MAX_CODE_LEN + 1;
        4: bad.code_step = 0;
        5: bad.log_n = 9;
        6: bad.log_n = 4'($clog2(env.n_max) + 1);
        7: bad.blocks = 0;
        8: bad.bin_count = 0;
        9: bad.excl = 0;
        10: bad.blocks = 3;
        11: bad.padded = 1'b1;
      endcase
      env.start_job(bad, CAUSES_DONE, -1, 0, REFUSE_CONFIG);
    end

    // Two jobs queue, the third is BUSY, a capture is CAP_JOBS
    note("back-to-back jobs");
    target = env.sb.summaries;
    c = job(1'b0, 2, 3);
    env.start_job(c, CAUSES_DONE, chip_cell, 1);
    c = job(1'b1, 1, 4);
    env.start_job(c, CAUSES_DONE, chip_cell, 2);
    env.rd(REG_STATUS, st);
    check(st[5:4] == 2 && st[2], $sformatf("STATUS %08h with two jobs, want 2 queued and JOB_RUNNING", st));
    check(st[31:16] == env.sb.expected[0].cfg.tag, $sformatf("STATUS %08h, want the running job's TAG %04h", st,
                                                             env.sb.expected[0].cfg.tag));
    c = job(1'b0, 1, 2);
    env.start_job(c, CAUSES_DONE, -1, 0, REFUSE_BUSY);
    env.set_capture(2048, rate, shift_for(rate));
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_JOBS, "CAPTURE with jobs queued");
    env.rd(REG_SNAP_LEN, st);
    check(st == 2048, $sformatf("SNAP_LEN %0d after the refused capture", st));
    env.wait_summaries(target + 2);

    // Four more, each started as soon as the queue has a place
    for (int k = 0; k < 4; k++) begin
      do env.rd(REG_STATUS, st); while (st[5:4] == 2);
      c = job(k % 2, $urandom_range(1, k % 2 ? 1 : 2), $urandom_range(1, 4));
      env.start_job(c, CAUSES_DONE, chip_cell, c.bin_count / 2);
    end
    env.wait_summaries(target + 6);

    // A job waits for a capture in progress; one that does not fit it is refused
    note("job waiting for a capture");
    env.sample_period = 10;
    env.synth.sigs.delete();
    begin
      longint unsigned at;
      acq_job_cfg s;
      at = env.accepted + 500;
      s = new_cfg(511, 0, 10, 1'b0, 1, 1);
      chip_cell = $urandom_range(0, 40);
      main = add_scene(s, rate, at, chip_cell, 0.0, doppler, 50.0, 0, 1);
      env.load_code(0, main);
      env.start_capture(3072, rate, shift_for(rate), 1'b1, at);
    end
    env.rd(REG_STATUS, st);
    check(st[0] && !st[1], $sformatf("STATUS %08h during the capture", st));
    c = job(1'b1, 2, 3);
    env.start_job(c, CAUSES_DONE, chip_cell, 1);
    bad = job(1'b1, 3, 1);
    env.start_job(bad, CAUSES_DONE, -1, 0, REFUSE_CONFIG);
    env.rd(REG_STATUS, st);
    check(st[5:4] == 1 && !st[2], $sformatf("STATUS %08h with a job waiting for the capture", st));
    env.finish_capture();
    env.wait_summaries(target + 7);

    // CAPTURE and START in one write: the capture acts first and the job waits for it
    note("CAPTURE and START in one write");
    env.wait_idle();
    env.synth.sigs.delete();
    begin
      longint unsigned at;
      acq_job_cfg s;
      refuse_e cause;
      at = env.accepted + 500;
      s = new_cfg(511, 0, 10, 1'b0, 1, 1);
      chip_cell = $urandom_range(0, 40);
      main = add_scene(s, rate, at, chip_cell, 0.0, doppler, 50.0, 0, 1);
      env.load_code(0, main);
      env.set_capture(2048, rate, shift_for(rate), 1'b1, at);
      env.snap_len = 2048;
      c = job(1'b1, 1, 3);
      env.write_job(c);
      env.sb.expect_job(c, CAUSES_DONE, chip_cell, 1);
      env.command((32'(1) << CMD_CAPTURE) | (32'(1) << CMD_START), cause);
      check(cause == REFUSE_NONE, $sformatf("CAPTURE and START in one write: refusal %s", cause.name()));
      env.rd(REG_STATUS, st);
      check(st[0] && st[5:4] == 1 && !st[2], $sformatf("STATUS %08h after CAPTURE and START", st));
      env.finish_capture();
      env.wait_summaries(target + 8);
    end
    env.sample_period = 1;
  endtask

  task run_abort();
    acq_job_cfg c, queued;
    acq_result r;
    logic [31:0] st;
    int unsigned target;
    prepare(3072);
    target = env.sb.summaries;

    // ABORT in mid-block, a queued job is CANCELLED
    note("ABORT in mid-block with a job queued");
    c = job(1'b0, 3, 8);
    env.start_job(c, CAUSES_ABORTED);
    queued = job(1'b1, 1, 2);
    env.start_job(queued, CAUSES_CANCELLED);
    wait_bin(2);
    env.wait_cycles($urandom_range(0, 2000));
    env.wr(REG_CMD, 32'(1) << CMD_ABORT);
    env.wait_summaries(target + 2);
    env.wait_idle();
    if (env.sb.results.size() >= 2) begin
      r = env.sb.results[env.sb.results.size() - 2];
      note($sformatf("aborted job recorded %0d of %0d bins", r.bin_total, c.bin_count));
      check(r.bin_total >= 1 && r.bin_total < c.bin_count, $sformatf("aborted job recorded %0d bins", r.bin_total));
    end

    // ABORT with the stream held: records of finished bins, then the summary
    note("ABORT with the stream held");
    env.mon.hold = 1'b1;
    c = job(1'b0, 1, 9);
    env.start_job(c, CAUSES_ABORTED);
    queued = job(1'b0, 2, 2);
    env.start_job(queued, CAUSES_CANCELLED);
    env.wait_cycles(20 * 1024);
    env.rd(REG_STATUS, st);
    check(st[2], $sformatf("STATUS %08h: the job ended with the stream held", st));
    env.wr(REG_CMD, 32'(1) << CMD_ABORT);
    env.wait_cycles(4000);
    env.mon.hold = 1'b0;
    env.wait_summaries(target + 4);
    if (env.sb.results.size() >= 2) begin
      r = env.sb.results[env.sb.results.size() - 2];
      note($sformatf("job aborted with the stream held recorded %0d of %0d bins", r.bin_total, c.bin_count));
      check(r.bin_total >= 4 && r.bin_total < c.bin_count, $sformatf("job aborted while held recorded %0d bins", r.bin_total));
    end

    // ABORT and START in one write
    note("ABORT and START in one write");
    c = job(1'b0, 2, 6);
    env.start_job(c, CAUSES_ABORTED);
    wait_bin(1);
    queued = job(1'b1, 1, 3);
    env.write_job(queued);
    env.sb.expect_job(queued, CAUSES_DONE, chip_cell, 1);
    env.wr(REG_CMD, (32'(1) << CMD_ABORT) | (32'(1) << CMD_START));
    env.wait_summaries(target + 6);

    // ABORT with no job has no effect
    env.wait_idle();
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wr(REG_CMD, 32'(1) << CMD_ABORT);
    env.wait_cycles(100);
    env.rd_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after ABORT with no job");
    check(env.sb.summaries == target + 6, "a summary after ABORT with no job");
  endtask

  task run_backpressure();
    acq_job_cfg c;
    logic [31:0] st, bin;
    int unsigned target;
    prepare(4096);
    target = env.sb.summaries;

    // Random backpressure over back-to-back jobs
    note("random backpressure");
    env.mon.ready_percent = 30;
    for (int k = 0; k < 3; k++) begin
      do env.rd(REG_STATUS, st); while (st[5:4] == 2);
      c = job(k == 1, k == 1 ? 2 : 3, 7);
      env.start_job(c, CAUSES_DONE, chip_cell, 3);
    end

    // Snapshot reads wait for the sequencer and still match
    env.check_snapshot(4096, 3);
    env.wait_summaries(target + 3);

    // Held stream: the search pauses between bins, then every record arrives
    note("held stream");
    env.mon.ready_percent = 100;
    env.mon.hold = 1'b1;
    c = job(1'b0, 1, 12);
    env.start_job(c, CAUSES_DONE, chip_cell, 6);
    env.wait_cycles(16 * 1024 + 8000);
    env.rd(REG_BIN_STATUS, bin);
    env.rd(REG_STATUS, st);
    note($sformatf("held: BIN_STATUS %0d, STATUS %08h", bin[9:0], st));
    check(st[2] && bin[9:0] <= RECORD_SLOTS + 1,
          $sformatf("held stream: BIN_STATUS %0d STATUS %08h, want the job paused within %0d bins", bin[9:0], st,
                    RECORD_SLOTS + 1));
    for (int k = 0; k < 6; k++) begin
      env.mon.hold = 1'b0;
      env.wait_cycles($urandom_range(1, 12));
      env.mon.hold = 1'b1;
      env.wait_cycles($urandom_range(100, 3000));
    end
    env.mon.hold = 1'b0;
    env.wait_summaries(target + 4);
  endtask

  task run_parity();
    acq_job_cfg c;
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned target;
    int word;
    prepare(2048);
    target = env.sb.summaries;
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wr(REG_IRQ_ENABLE, 32'(1) << IRQ_PARITY);

    // One word of the code stored with inverted parity
    word = $urandom_range(0, (main.code_len - 1) / 32);
    env.wr(REG_TEST, 1);
    env.model.set_test_parity(1'b1);
    env.write_code_word(0, word, main.code_word(word));
    env.wr(REG_TEST, 0);
    env.model.set_test_parity(1'b0);
    env.axil.read(CODE_WINDOW_BASE + 18'(4 * word), data, resp);
    check(resp == RESP_SLVERR, $sformatf("read of a word with bad parity: response %b", resp));
    note($sformatf("word %0d stored with inverted parity", word));
    c = job(1'b0, 1, 3);
    env.start_job(c, CAUSES_PARITY);
    env.wait_summaries(target + 1);
    env.wait_cycles(4);
    env.rd(REG_IRQ_STATUS, data);
    check(data[IRQ_PARITY] && data[IRQ_JOB_DONE], $sformatf("IRQ_STATUS %08h after the parity error", data));
    check(env.vif.irq === 1'b1, "irq low after the parity error with PARITY enabled");
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wait_cycles(2);
    check(env.vif.irq === 1'b0, "irq high after the clear");

    // A bad word in the other bank is not read
    env.wr(REG_TEST, 1);
    env.model.set_test_parity(1'b1);
    env.write_code_word(1, word, 32'h0F0F_0F0F);
    env.wr(REG_TEST, 0);
    env.model.set_test_parity(1'b0);
    env.write_code_word(0, word, main.code_word(word));
    c = job(1'b1, 1, 3);
    env.start_job(c, CAUSES_DONE, chip_cell, 1);
    env.wait_summaries(target + 2);
    env.rd(REG_IRQ_STATUS, data);
    check(!data[IRQ_PARITY] && data[IRQ_JOB_DONE], $sformatf("IRQ_STATUS %08h after a clean job", data));
  endtask

  task run_bank_swap();
    acq_job_cfg a, b;
    acq_sig second;
    int unsigned target;
    int second_cell;
    prepare(2048);
    target = env.sb.summaries;

    // A job on bank 0 runs while bank 1 is loaded for a queued job
    a = job(1'b0, 2, 6);
    env.start_job(a, CAUSES_DONE, chip_cell, 3);
    env.write_code_word(0, 0, main.code_word(0));
    second = env.synth.sigs[1];
    b = job(1'b1, 1, 2);
    b.bank = 1'b1;
    set_bins(b, rate, second.doppler_hz, 0, 1000.0);
    second_cell = truth_cell(second, env.sb.snap_start, rate, 1024);
    for (int j = 0; j < 32; j++) env.wr(CODE_WINDOW_BASE + 18'h800 + 18'(4 * j), ~second.code_word(j));
    env.start_job(b, CAUSES_DONE);
    note("loading bank 1 while bank 0 is read and its job is queued");
    env.load_code(1, second);
    env.wait_summaries(target + 2);
    note($sformatf("second signal at cell %0d", second_cell));
  endtask

  task run_reset();
    acq_job_cfg c;
    logic [31:0] data;
    int unsigned target;
    prepare(2048);
    c = job(1'b0, 2, 6);
    env.start_job(c, CAUSES_DONE);
    wait_bin(2);
    env.wait_cycles($urandom_range(0, 1000));

    // Reset in mid-job; AXI4-Lite write and read and a sample in the first cycle after it
    note("reset in mid-job");
    env.vif.rst_n <= 1'b0;
    env.wait_cycles(6);
    env.snap_len = 0;
    env.vif.rst_n <= 1'b1;
    env.vif.awvalid <= 1'b1;
    env.vif.awaddr <= REG_IRQ_ENABLE;
    env.vif.wvalid <= 1'b1;
    env.vif.wdata <= 32'h0000_0015;
    env.vif.wstrb <= 4'hF;
    env.vif.bready <= 1'b1;
    env.vif.arvalid <= 1'b1;
    env.vif.araddr <= REG_VERSION;
    env.vif.rready <= 1'b1;
    @(posedge env.vif.clk);
    check(env.vif.awready === 1'b1 && env.vif.wready === 1'b1 && env.vif.arready === 1'b1,
          $sformatf("first cycle after reset: awready %b wready %b arready %b", env.vif.awready, env.vif.wready,
                    env.vif.arready));
    if (env.vif.awready) env.vif.awvalid <= 1'b0;
    if (env.vif.wready) env.vif.wvalid <= 1'b0;
    if (env.vif.arready) env.vif.arvalid <= 1'b0;
    fork
      begin
        int unsigned t;
        t = 0;
        while (!(env.vif.bvalid === 1'b1) && t < 100) begin
          @(posedge env.vif.clk);
          if (env.vif.awready) env.vif.awvalid <= 1'b0;
          if (env.vif.wready) env.vif.wvalid <= 1'b0;
          t++;
        end
        check(env.vif.bvalid === 1'b1 && env.vif.bresp == RESP_OKAY, "no OKAY write response after reset");
        env.vif.bready <= 1'b0;
        env.vif.awvalid <= 1'b0;
        env.vif.wvalid <= 1'b0;
      end
      begin
        int unsigned t;
        t = 0;
        while (!(env.vif.rvalid === 1'b1) && t < 100) begin
          @(posedge env.vif.clk);
          if (env.vif.arready) env.vif.arvalid <= 1'b0;
          t++;
        end
        check(env.vif.rvalid === 1'b1 && env.vif.rdata == VERSION_VALUE,
              $sformatf("read of VERSION after reset: valid %b data %08h", env.vif.rvalid, env.vif.rdata));
        env.vif.rready <= 1'b0;
        env.vif.arvalid <= 1'b0;
      end
    join
    @(posedge env.vif.clk);
    env.rd_expect(REG_IRQ_ENABLE, 32'h15, "IRQ_ENABLE written in the first cycle after reset");
    env.rd_expect(REG_STATUS, 0, "STATUS after reset");
    env.rd_expect(REG_SNAP_LEN, 0, "SNAP_LEN after reset");
    env.rd_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    env.wr(REG_IRQ_ENABLE, 0);
    env.sample_on = 1'b0;
    env.wait_cycles(8);
    env.rd_expect(REG_COUNT_LO, 32'(env.accepted), "COUNT_LO after reset");
    env.sample_on = 1'b1;
    env.wait_cycles(3000);
    check(env.sb.summaries == 0 && env.sb.open_beats.size() == 0, "a record of the job lost at reset came out");

    // A clean job after reset
    note("clean job after reset");
    prepare(2048);
    target = env.sb.summaries;
    c = job(1'b1, 1, 3);
    env.start_job(c, CAUSES_DONE, chip_cell, 1);
    env.wait_summaries(target + 1);
  endtask

  task run_throughput();
    acq_job_cfg c;
    acq_result r;
    real ratio, want;
    int unsigned target;
    if (!$value$plusargs("THROUGHPUT_MIN=%f", want)) want = 0.97;
    prepare(4096);
    target = env.sb.summaries;
    c = job(1'b0, 4, 25);
    env.start_job(c, CAUSES_DONE, chip_cell, 12);
    env.wait_summaries(target + 1, 2_000_000);
    r = last_result();
    if (r == null) return;
    ratio = real'((c.bin_count * c.blocks + 1) * c.l()) / real'(r.cycles);
    note($sformatf("throughput: F = %0d blocks of L = %0d, %0d cycles to the summary, (F + 1) L over cycles = %0.4f",
                   c.bin_count * c.blocks, c.l(), r.cycles, ratio));
    check(!r.stalled, "the stream was held in the throughput job");
    check(ratio >= want, $sformatf("throughput %0.4f below %0.2f", ratio, want));
  endtask
endclass
