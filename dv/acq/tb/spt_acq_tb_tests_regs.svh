// Register, capture and power tests

class acq_reg_field;
  logic [17:0] addr;
  logic [31:0] mask;
  logic [31:0] reset_value;
  string       name;
endclass

class acq_test_regs extends acq_test;
  acq_reg_field fields[$];

  function new(acq_env env);
    super.new(env, "regs");
    max_cycles = 400_000;
  endfunction

  function void add(logic [17:0] addr, logic [31:0] mask, logic [31:0] reset_value, string field_name);
    acq_reg_field f;
    f = new();
    f.addr = addr;
    f.mask = mask;
    f.reset_value = reset_value;
    f.name = field_name;
    fields.push_back(f);
  endfunction

  task run();
    logic [31:0] data, prior, later, lo, hi;
    logic [1:0] resp;
    logic [17:0] unmapped[$];

    add(REG_IRQ_ENABLE, 32'h0000_001F, 0, "IRQ_ENABLE");
    add(REG_CAP_CTRL, 32'h0000_1F71, 32'h0000_0A00, "CAP_CTRL");
    add(REG_CAP_RATE, 32'hFFFF_FFFF, RATE_4096K, "CAP_RATE");
    add(REG_CAP_LEN, 32'h0003_FFFF, 0, "CAP_LEN");
    add(REG_CAP_AT_LO, 32'hFFFF_FFFF, 0, "CAP_AT_LO");
    add(REG_CAP_AT_HI, 32'hFFFF_FFFF, 0, "CAP_AT_HI");
    add(REG_JOB_CODE, 32'h3FFF_00F1, 0, "JOB_CODE");
    add(REG_JOB_STEP, 32'hFFFF_FFFF, 0, "JOB_STEP");
    add(REG_JOB_SIZE, 32'h03FF_FF1F, 0, "JOB_SIZE");
    add(REG_JOB_F0, 32'hFFFF_FFFF, 0, "JOB_F0");
    add(REG_JOB_DF, 32'hFFFF_FFFF, 0, "JOB_DF");
    add(REG_JOB_DRIFT0, 32'hFFFF_FFFF, 0, "JOB_DRIFT0");
    add(REG_JOB_DRIFT_STEP, 32'hFFFF_FFFF, 0, "JOB_DRIFT_STEP");
    add(REG_JOB_SCALE_FWD, 32'hFFFF_FFFF, 0, "JOB_SCALE_FWD");
    add(REG_JOB_SCALE_INV, 32'h0F1F_FFFF, 0, "JOB_SCALE_INV");
    add(REG_JOB_DETECT, 32'h00FF_FFFF, 0, "JOB_DETECT");
    add(REG_JOB_TAG, 32'h0000_FFFF, 0, "JOB_TAG");
    add(REG_TEST, 32'h0000_0001, 0, "TEST");

    // Leave reset with samples off
    env.sample_on = 1'b0;
    env.mon.ready_percent = 100;
    env.reset_dut(8);
    env.wait_cycles(4);

    // Reset values
    note("reset values");
    env.rd_expect(REG_VERSION, VERSION_VALUE, "VERSION");
    env.rd_expect(REG_CMD, 0, "CMD");
    env.rd_expect(REG_STATUS, 0, "STATUS");
    env.rd_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
    env.rd_expect(REG_BIN_STATUS, 0, "BIN_STATUS");
    env.rd_expect(REG_CAP_START_LO, 0, "CAP_START_LO");
    env.rd_expect(REG_CAP_START_HI, 0, "CAP_START_HI");
    env.rd_expect(REG_CAP_SAT, 0, "CAP_SAT");
    env.rd_expect(REG_COUNT_LO, 0, "COUNT_LO");
    env.rd_expect(REG_COUNT_HI, 0, "COUNT_HI");
    env.rd_expect(REG_PWR_MEAN, 0, "PWR_MEAN");
    env.rd_expect(REG_PWR_COUNT, 0, "PWR_COUNT");
    env.rd_expect(REG_SNAP_LEN, 0, "SNAP_LEN");
    foreach (fields[k]) env.rd_expect(fields[k].addr, fields[k].reset_value, {fields[k].name, " reset"});

    // Fields and strobes, bus orders at random
    note("fields and byte strobes");
    for (int round = 0; round < 6; round++) begin
      env.axil.order = axil_order_e'(round % 3);
      foreach (fields[k]) begin
        logic [31:0] value, strobe_mask, want;
        logic [3:0] strb;
        env.rd(fields[k].addr, prior);
        value = $urandom;
        strb = round < 2 ? 4'hF : 4'($urandom_range(1, 15));
        strobe_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        want = ((prior & ~strobe_mask) | (value & strobe_mask)) & fields[k].mask;
        env.wr(fields[k].addr, value, strb);
        env.rd_expect(fields[k].addr, want, $sformatf("%s after %08h strobes %b", fields[k].name, value, strb));
      end
    end
    env.axil.order = AXIL_ANY_ORDER;
    env.wr(REG_TEST, 0);
    env.wr(REG_IRQ_ENABLE, 0);

    // Read-only registers ignore writes with OKAY
    note("read-only registers");
    env.wr(REG_VERSION, 32'hFFFF_FFFF);
    env.rd_expect(REG_VERSION, VERSION_VALUE, "VERSION after a write");
    env.wr(REG_STATUS, 32'hFFFF_FFFF);
    env.rd_expect(REG_STATUS, 0, "STATUS after a write");
    env.wr(REG_SNAP_LEN, 32'hFFFF_FFFF);
    env.rd_expect(REG_SNAP_LEN, 0, "SNAP_LEN after a write");
    env.wr(REG_CAP_SAT, 32'hFFFF_FFFF);
    env.rd_expect(REG_CAP_SAT, 0, "CAP_SAT after a write");
    env.wr(REG_PWR_COUNT, 32'hFFFF_FFFF);
    env.rd_expect(REG_PWR_COUNT, 0, "PWR_COUNT after a write");

    // Unmapped offsets: SLVERR, reads of 0
    note("unmapped offsets");
    unmapped = '{18'h00018, 18'h0001C, 18'h00054, 18'h0007C, 18'h000AC, 18'h000BC, 18'h000C4, 18'h00100,
                 18'h00FFC, 18'h02000, 18'h10000, 18'h1FFFC};
    foreach (unmapped[k]) begin
      logic [1:0] rresp;
      env.axil.read(unmapped[k], data, rresp);
      check(rresp == RESP_SLVERR && data == 0, $sformatf("read of unmapped %05h: %08h response %b", unmapped[k],
                                                        data, rresp));
      env.wr_resp(unmapped[k], $urandom, 4'hF, resp);
      check(resp == RESP_SLVERR, $sformatf("write to unmapped %05h: response %b", unmapped[k], resp));
    end

    // Snapshot window writes
    env.wr_resp(SNAP_WINDOW_BASE, 32'h1234_5678, 4'hF, resp);
    check(resp == RESP_SLVERR, $sformatf("write to the snapshot window: response %b", resp));
    env.wr_resp(SNAP_WINDOW_BASE + 18'h1FFFC, 32'h1234_5678, 4'hF, resp);
    check(resp == RESP_SLVERR, $sformatf("write to the snapshot window end: response %b", resp));

    // Code window: whole words, strobes, words 320 to 511 and parity
    note("code window");
    for (int bank = 0; bank < 2; bank++) begin
      for (int j = 0; j < 8; j++) begin
        int word;
        logic [31:0] value;
        logic [3:0] strb;
        word = j < 4 ? j : $urandom_range(4, 319);
        value = $urandom;
        env.wr(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), value);
        env.rd_expect(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), value, $sformatf("code bank %0d word %0d",
                                                                                         bank, word));
        strb = 4'($urandom_range(1, 14));
        env.wr_resp(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), ~value, strb, resp);
        check(resp == RESP_SLVERR, $sformatf("code write with strobes %b: response %b", strb, resp));
        env.rd_expect(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), value,
                      $sformatf("code bank %0d word %0d after a partial write", bank, word));
      end
      for (int j = 0; j < 4; j++) begin
        int word;
        logic [1:0] rresp;
        word = j == 0 ? 320 : j == 1 ? 511 : $urandom_range(321, 510);
        env.axil.read(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), data, rresp);
        check(rresp == RESP_SLVERR, $sformatf("read of code bank %0d word %0d: response %b", bank, word, rresp));
        env.wr_resp(CODE_WINDOW_BASE + 18'(bank * 'h800 + 4 * word), $urandom, 4'hF, resp);
        check(resp == RESP_SLVERR, $sformatf("write of code bank %0d word %0d: response %b", bank, word, resp));
      end
    end
    begin
      logic [1:0] rresp;
      env.wr(REG_TEST, 1);
      env.wr(CODE_WINDOW_BASE + 18'h10, 32'hA5A5_0001);
      env.wr(REG_TEST, 0);
      env.axil.read(CODE_WINDOW_BASE + 18'h10, data, rresp);
      check(rresp == RESP_SLVERR && data == 32'hA5A5_0001,
            $sformatf("code word written with inverted parity: %08h response %b", data, rresp));
      env.wr(CODE_WINDOW_BASE + 18'h10, 32'hA5A5_0001);
      env.axil.read(CODE_WINDOW_BASE + 18'h10, data, rresp);
      check(rresp == RESP_OKAY, $sformatf("code word rewritten: response %b", rresp));
    end

    // CMD: reads 0, acts only with strobe 0
    note("commands and interrupts");
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wr(REG_CMD, 32'h2, 4'b1110);
    env.rd_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after START without strobe 0");
    env.rd_expect(REG_CMD, 0, "CMD read");

    // Refusal raises REFUSED, irq follows the enable, W1C
    env.command_expect(32'(1) << CMD_START, REFUSE_NO_SNAPSHOT, "START with no snapshot");
    env.rd_expect(REG_STATUS, {20'd0, 4'(REFUSE_NO_SNAPSHOT), 8'h00}, "STATUS after the refusal");
    env.wr(REG_CMD, 32'h2);
    env.rd_expect(REG_IRQ_STATUS, 32'h8, "IRQ_STATUS after a refusal");
    check(env.vif.irq === 1'b0, "irq high with IRQ_ENABLE 0");
    env.wr(REG_IRQ_ENABLE, 32'h8);
    env.wait_cycles(2);
    check(env.vif.irq === 1'b1, "irq low with REFUSED pending and enabled");
    env.wr(REG_IRQ_STATUS, 32'h17);
    env.rd_expect(REG_IRQ_STATUS, 32'h8, "IRQ_STATUS after writing 1 to other bits");
    env.wr(REG_IRQ_STATUS, 32'h8, 4'b0001);
    env.rd_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C");
    env.wait_cycles(2);
    check(env.vif.irq === 1'b0, "irq high after the clear");
    env.wr(REG_CAP_LEN, 6);
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_CONFIG, "CAPTURE of 6 outputs");
    env.rd_expect(REG_STATUS, {20'd0, 4'(REFUSE_CAP_CONFIG), 8'h00}, "STATUS after the capture refusal");
    env.wr(REG_IRQ_STATUS, 32'h1F);
    env.wr(REG_IRQ_ENABLE, 0);

    // ABORT with no job has no effect
    env.wr(REG_CMD, 32'h4);
    env.rd_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after ABORT with no job");
    env.rd_expect(REG_STATUS, {20'd0, 4'(REFUSE_CAP_CONFIG), 8'h00}, "STATUS after ABORT with no job");

    // A read and a write of one register offered in the same cycle: when both are
    // taken in one cycle, the read returns the new value
    note("read and write in one cycle");
    for (int k = 0; k < 8; k++) begin
      logic [31:0] old_value, new_value, seen;
      longint unsigned write_cycle, read_cycle;
      bit aw_done, w_done, ar_done, r_done, b_done;
      old_value = $urandom;
      new_value = ~old_value;
      env.wr(REG_JOB_F0, old_value);
      env.wait_cycles(2);
      env.vif.awvalid <= 1'b1;
      env.vif.awaddr <= REG_JOB_F0;
      env.vif.wvalid <= 1'b1;
      env.vif.wdata <= new_value;
      env.vif.wstrb <= 4'hF;
      env.vif.arvalid <= 1'b1;
      env.vif.araddr <= REG_JOB_F0;
      env.vif.bready <= 1'b1;
      env.vif.rready <= 1'b1;
      {aw_done, w_done, ar_done, r_done, b_done} = '0;
      write_cycle = 0;
      read_cycle = 0;
      for (int t = 0; t < 50 && !(r_done && b_done); t++) begin
        @(posedge env.vif.clk);
        if (env.vif.awvalid && env.vif.awready) begin
          aw_done = 1'b1;
          env.vif.awvalid <= 1'b0;
        end
        if (env.vif.wvalid && env.vif.wready) begin
          w_done = 1'b1;
          env.vif.wvalid <= 1'b0;
        end
        if (aw_done && w_done && write_cycle == 0) write_cycle = env.cycle;
        if (env.vif.arvalid && env.vif.arready) begin
          ar_done = 1'b1;
          read_cycle = env.cycle;
          env.vif.arvalid <= 1'b0;
        end
        if (env.vif.rvalid && env.vif.rready) begin
          r_done = 1'b1;
          seen = env.vif.rdata;
          env.vif.rready <= 1'b0;
        end
        if (env.vif.bvalid && env.vif.bready) begin
          b_done = 1'b1;
          env.vif.bready <= 1'b0;
        end
      end
      check(r_done && b_done, "read and write in one cycle: no response");
      if (read_cycle == write_cycle)
        check(seen == new_value, $sformatf("read taken with the write: %08h, want the new value %08h", seen,
                                           new_value));
      else if (read_cycle > write_cycle)
        check(seen == new_value, $sformatf("read at cycle %0d after the write at %0d: %08h", read_cycle, write_cycle,
                                           seen));
      if (k == 0) note($sformatf("read taken at cycle %0d, write at %0d", read_cycle, write_cycle));
      env.wait_cycles(2);
    end

    // Sample counter and the COUNT latch
    note("sample counter");
    env.sample_period = 3;
    env.sample_on = 1'b1;
    env.wait_samples(500);
    prior = 32'(env.accepted);
    env.rd(REG_COUNT_LO, lo);
    later = 32'(env.accepted);
    env.wait_samples(100);
    env.rd(REG_COUNT_HI, hi);
    check(lo >= prior && lo <= later, $sformatf("COUNT_LO %0d, accepted %0d to %0d around the read", lo, prior,
                                                later));
    check(hi == 0, $sformatf("COUNT_HI %08h", hi));
    env.sample_on = 1'b0;
    env.wait_cycles(8);
    env.rd_expect(REG_COUNT_LO, 32'(env.accepted), "COUNT_LO with samples stopped");
    env.rd_expect(REG_COUNT_HI, 0, "COUNT_HI with samples stopped");
  endtask
endclass

class acq_test_capture extends acq_test;

  function new(acq_env env);
    super.new(env, "capture");
    max_cycles = 3_000_000;
  endfunction

  // Independent resampler and power window over the logged inputs from reset.
  // restart is the count of a capture's first sample (or -1), window_from the
  // output at which the current window series started.
  function void pwr_reference(int unsigned rate, longint restart, longint unsigned window_from, int pwr_log,
                              output longint unsigned mean, output longint unsigned count);
    longint unsigned phase, next;
    int sum_i, sum_q;
    longint unsigned outputs, acc, in_window;
    phase = 0;
    sum_i = 0;
    sum_q = 0;
    outputs = 0;
    acc = 0;
    in_window = 0;
    mean = 0;
    count = 0;
    foreach (env.log_i[n]) begin
      if (longint'(n) == restart) begin
        phase = 0;
        sum_i = 0;
        sum_q = 0;
      end
      sum_i += 2 * int'($signed(env.log_i[n])) + 1;
      sum_q += 2 * int'($signed(env.log_q[n])) + 1;
      next = phase + rate;
      phase = next & 64'hFFFF_FFFF;
      if (next >> 32) begin
        if (outputs >= window_from) begin
          acc += longint'(sum_i * sum_i + sum_q * sum_q);
          in_window++;
          if (in_window == (1 << pwr_log)) begin
            mean = acc >> pwr_log;
            count++;
            acc = 0;
            in_window = 0;
          end
        end
        outputs++;
        sum_i = 0;
        sum_q = 0;
      end
    end
  endfunction

  function longint unsigned outputs_so_far(int unsigned rate, longint restart);
    longint unsigned phase, next, outputs;
    phase = 0;
    outputs = 0;
    foreach (env.log_i[n]) begin
      if (longint'(n) == restart) phase = 0;
      next = phase + rate;
      phase = next & 64'hFFFF_FFFF;
      if (next >> 32) outputs++;
    end
    return outputs;
  endfunction

  task check_pwr(int unsigned rate, longint restart, longint unsigned window_from, int pwr_log, string what);
    longint unsigned mean, count;
    logic [31:0] seen_mean, seen_count;
    pwr_reference(rate, restart, window_from, pwr_log, mean, count);
    env.rd(REG_PWR_MEAN, seen_mean);
    env.rd(REG_PWR_COUNT, seen_count);
    note($sformatf("%s: PWR_MEAN %0d PWR_COUNT %0d, reference %0d and %0d", what, seen_mean, seen_count, mean, count));
    check(seen_count == count, $sformatf("%s: PWR_COUNT %0d, want %0d", what, seen_count, count));
    if (count > 0) check(seen_mean == mean, $sformatf("%s: PWR_MEAN %0d, want %0d", what, seen_mean, mean));
  endtask

  task log_samples(longint unsigned n);
    env.wait_samples(n);
  endtask

  task run();
    logic [31:0] st, data, lo, hi;
    longint unsigned start, at, window_from, count_now;
    int unsigned len, rate, shift;

    void'(env.synth.add_signal(1023, 0, 0.1, 0.0, 1234.0, 50.0, 1));

    // Power window from reset, with samples stopped for each read
    env.sample_on = 1'b0;
    env.log_inputs = 1'b1;
    env.reset_dut(8);
    env.wait_cycles(2);
    env.wr(REG_CAP_CTRL, 32'h0000_0400);
    env.sample_period = 1;
    env.sample_on = 1'b1;
    log_samples(3000);
    env.sample_on = 1'b0;
    env.wait_cycles(20);
    check_pwr(RATE_4096K, -1, 0, 4, "power after 3000 samples");
    env.sample_on = 1'b1;
    log_samples(1234);
    env.sample_on = 1'b0;
    env.wait_cycles(20);
    check_pwr(RATE_4096K, -1, 0, 4, "power after 4234 samples");

    // PWR_RESTART starts a window at the next output
    env.wr(REG_CMD, 32'(1) << CMD_PWR_RESTART);
    window_from = outputs_so_far(RATE_4096K, -1);
    env.rd_expect(REG_PWR_COUNT, 0, "PWR_COUNT after PWR_RESTART");
    env.sample_on = 1'b1;
    log_samples(2500);
    env.sample_on = 1'b0;
    env.wait_cycles(20);
    check_pwr(RATE_4096K, -1, window_from, 4, "power after PWR_RESTART");

    // Immediate capture with samples flowing: the window runs across the restart
    note("immediate capture");
    len = 4 * $urandom_range(64, env.snap_samples / 4);
    env.set_capture(len, RATE_4096K, 3, 1'b0, 0, 4);
    env.sample_on = 1'b1;
    env.snap_len = len;
    fork
      log_samples(longint'(len) * 10 + 2000);
      begin
        env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_NONE, "CAPTURE");
        env.rd(REG_STATUS, st);
        check(st[0] && !st[1], $sformatf("STATUS %08h during the capture, want CAPTURE_BUSY", st));
        env.rd_expect(REG_SNAP_LEN, 0, "SNAP_LEN during the capture");
        env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_ACTIVE, "CAPTURE during a capture");
      end
    join
    env.sample_on = 1'b0;
    env.wait_cycles(20);
    env.finish_capture();
    start = env.sb.snap_start;
    check(start > 0 && start < longint'(env.log_i.size()), $sformatf("CAP_START %0d", start));
    check_pwr(RATE_4096K, longint'(start), window_from, 4, "power across the capture restart");
    env.rd(REG_CAP_SAT, data);
    check(data == env.model.capture_sat(), $sformatf("CAP_SAT %0d, model %0d", data, env.model.capture_sat()));
    env.check_snapshot(len);

    // Timed captures at random rates and shifts, one at a count in the future
    // and one at a count that has passed
    for (int round = 0; round < 3; round++) begin
      env.sample_on = 1'b1;
      env.sample_period = 1 + round;
      len = 4 * $urandom_range(1, env.snap_samples / 16);
      rate = round == 0 ? RATE_MIN : $urandom_range(RATE_MIN, 32'hFFFF_FFFF);
      shift = round == 2 ? 0 : $urandom_range(0, 7);
      count_now = env.accepted;
      at = round == 1 ? count_now / 2 : count_now + 3000;
      note($sformatf("timed capture: %0d outputs, RATE %08h, SHIFT %0d, at %0d (count about %0d)", len, rate,
                     shift, at, count_now));
      env.start_capture(len, rate, shift, 1'b1, at);
      env.finish_capture();
      start = env.sb.snap_start;
      if (round == 1) check(start > at && start > count_now, $sformatf("late timed capture: CAP_START %0d", start));
      else check(start == at, $sformatf("timed capture: CAP_START %0d, want %0d", start, at));
      env.rd(REG_CAP_SAT, data);
      check(data == env.model.capture_sat(), $sformatf("CAP_SAT %0d, model %0d", data, env.model.capture_sat()));
      if (round == 2) check(data > 0, "SHIFT 0 saturated no output");
      env.check_snapshot(len);
    end

    // Capture refusals for the length and rate
    note("capture refusals");
    env.set_capture(0, RATE_4096K, 3);
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_CONFIG, "CAPTURE of 0 outputs");
    env.set_capture(env.snap_samples - 2, RATE_4096K, 3);
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_CONFIG, "CAPTURE of a length not a multiple of 4");
    env.set_capture(env.snap_samples + 4, RATE_4096K, 3);
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_CONFIG, "CAPTURE beyond SNAP_SAMPLES");
    env.set_capture(64, RATE_MIN - 1, 3);
    env.command_expect(32'(1) << CMD_CAPTURE, REFUSE_CAP_CONFIG, "CAPTURE with RATE below the minimum");
    env.rd_expect(REG_SNAP_LEN, env.snap_len, "SNAP_LEN after refused captures");

    // Largest capture at the minimum rate, checked on a sample of words
    env.sample_period = 1;
    env.capture(env.snap_samples, RATE_MIN, 5);
    env.rd(REG_CAP_SAT, data);
    check(data == env.model.capture_sat(), $sformatf("CAP_SAT %0d, model %0d", data, env.model.capture_sat()));
    env.check_snapshot(env.snap_samples, 7);
  endtask
endclass
