// Test environment: drivers, monitors, model and scoreboard

localparam int unsigned CYCLES_PER_SAMPLE = 10;
localparam int unsigned SETTLE_CYCLES = 4500;
localparam int unsigned LATE_OFFSET_FIRST = 470;

class spt_env;
  virtual spt_tb_if vif;
  int unsigned num_engines;
  bit          vevl_enable;
  bit          secondary_enable;

  spt_model       model;
  spt_synth       synth;
  spt_axil_master axil;
  spt_stream_sink sink;
  spt_scoreboard  sb;
  spt_timing      timing;

  // Sample driver; the period may drop to 4 for a burst
  bit          sample_on;
  int unsigned sample_period;
  int unsigned sample_phase;
  longint unsigned cycle;
  longint unsigned handover_cycle;
  longint unsigned last_sample_cycle;

  // AXI4-Lite monitor
  logic [19:0] aw_addr_q[$];
  logic [31:0] w_data_q[$];
  logic [3:0]  w_strb_q[$];
  logic [19:0] b_addr_q[$];
  logic [1:0]  b_resp_q[$];
  logic [19:0] r_addr_q[$];
  read_exp_t   r_exp_q[$];
  bit          b_stalled;
  logic [1:0]  b_stall_resp;
  bit          r_stalled;
  logic [31:0] r_stall_data;
  logic [1:0]  r_stall_resp;

  // Reset
  bit          in_reset;
  int unsigned resets;

  // Block of the last late window handed to a test
  longint      window_block;

  // Progress
  int unsigned progress_every;
  int unsigned progress_last;

  function new(virtual spt_tb_if vif, int unsigned num_engines, bit vevl_enable, bit secondary_enable,
               longint seed);
    this.vif = vif;
    this.num_engines = num_engines;
    this.vevl_enable = vevl_enable;
    this.secondary_enable = secondary_enable;
    model = new(num_engines, vevl_enable, secondary_enable);
    synth = new(seed);
    axil = new(vif);
    sink = new(vif);
    sb = new(model);
    timing = new(num_engines);
    progress_every = 50;
    window_block = -1;
    sample_period = CYCLES_PER_SAMPLE;
  endfunction

  function void idle_pins();
    axil.idle();
    vif.sample_valid <= 1'b0;
    vif.sample_i <= '0;
    vif.sample_q <= '0;
    vif.tready <= 1'b0;
  endfunction

  // Per-edge monitor; runs for the whole test
  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      sb.now = cycle;
      step();
    end
  endtask

  function void step();
    if (!vif.rst_n) begin
      reset_step();
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      sample_on = 1'b0;
    end

    // Slot ends and updates of the last cycle belong to the block before a hand-over now
    for (int e = 0; e < int'(num_engines); e++) begin
      if (vif.slot_load[e]) timing.slot_load(e, vif.slot_channel[e], vif.slot_block[e], cycle);
      if (vif.slot_done[e]) timing.slot_done(e, vif.slot_channel[e], cycle);
      if (vif.upd_valid[e]) timing.update(e, vif.upd_slot[e], vif.upd_apply[e], cycle);
    end

    // Samples first: a write in this cycle acts after them
    if (vif.sample_valid && model.control[0]) begin
      longint unsigned prior_blocks;
      prior_blocks = model.blocks_handed;
      model.now = cycle;
      model.sample(vif.sample_i, vif.sample_q);
      last_sample_cycle = cycle;
      if (model.sample_count != longint'(synth.next_n))
        sb.fail($sformatf("testbench: sample %0d accepted, synthesizer at %0d", model.sample_count,
                          synth.next_n));
      if (model.blocks_handed != prior_blocks) begin
        handover_cycle = cycle;
        timing.handover(cycle, 32'(model.sample_count / BLOCK_SAMPLES - 1), model.slots_last);
        if (model.blocks_handed - progress_last >= progress_every) begin
          progress_last = model.blocks_handed;
          $display("[%0t] block %0d: dumps %0d/%0d updates %0d/%0d records %0d/%0d errors %0d", $time,
                   model.blocks_handed, sb.n_dumps, model.n_dumps + model.n_markers, sb.n_updates,
                   model.n_updates, sb.n_records, model.n_records, sb.errors);
        end
      end
    end
    if (model.blocks_handed > 0 && cycle - handover_cycle >= SETTLE_CYCLES) model.settled = 1'b1;
    model.samples_quiet = !sample_on && cycle - last_sample_cycle > 2;

    axil_step();
    sink.clock();
    while (sink.done.size() > 0) sb.record_seen(sink.done.pop_front());
    if (sink.errors > 0) begin
      sb.fail($sformatf("stream protocol: %0d faults", sink.errors));
      sink.errors = 0;
    end
    drive_sample();
  endfunction

  // Reset: no port may accept a transfer, and the model restarts
  function void reset_step();
    if (!in_reset) begin
      in_reset = 1'b1;
      resets++;
      model.reset();
      sb.flush();
      timing.reset();
      synth.restart();
      aw_addr_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      b_addr_q.delete();
      b_resp_q.delete();
      r_addr_q.delete();
      r_exp_q.delete();
      b_stalled = 1'b0;
      r_stalled = 1'b0;
    end
    if (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid || vif.tvalid || vif.irq)
      sb.fail($sformatf("in reset: awready %b wready %b arready %b bvalid %b rvalid %b tvalid %b irq %b",
                        vif.awready, vif.wready, vif.arready, vif.bvalid, vif.rvalid, vif.tvalid, vif.irq));
    sink.clock();
    sink.done.delete();

    // Keep samples coming; the block must ignore them
    if (sample_on && sample_phase == 0) begin
      vif.sample_valid <= 1'b1;
      vif.sample_i <= 4'($urandom);
      vif.sample_q <= 4'($urandom);
    end else begin
      vif.sample_valid <= 1'b0;
    end
    sample_phase = (sample_phase + 1) % CYCLES_PER_SAMPLE;
  endfunction

  function void drive_sample();
    if (sample_phase >= sample_period) sample_phase = 0;
    if (sample_on && sample_phase == 0) begin
      logic [3:0] i, q;
      synth.next(i, q);
      vif.sample_valid <= 1'b1;
      vif.sample_i <= i;
      vif.sample_q <= q;
    end else begin
      vif.sample_valid <= 1'b0;
    end
    sample_phase = (sample_phase + 1) % sample_period;
  endfunction

  // Writes act in the model when both AW and W are in, before a read of the same edge
  function void axil_step();
    if (vif.awvalid && vif.awready) aw_addr_q.push_back(vif.awaddr);
    if (vif.wvalid && vif.wready) begin
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
    end
    if (aw_addr_q.size() > 0 && w_data_q.size() > 0) begin
      logic [19:0] addr;
      addr = aw_addr_q.pop_front();
      b_addr_q.push_back(addr);
      b_resp_q.push_back(model.write(addr, w_data_q.pop_front(), w_strb_q.pop_front()));
      sb.n_writes++;
    end
    if (vif.arvalid && vif.arready) begin
      r_addr_q.push_back(vif.araddr);
      r_exp_q.push_back(model.read(vif.araddr));
    end

    // Responses hold while stalled
    if (b_stalled && (!vif.bvalid || vif.bresp !== b_stall_resp)) sb.fail("AXI B changed while stalled");
    if (r_stalled && (!vif.rvalid || vif.rdata !== r_stall_data || vif.rresp !== r_stall_resp))
      sb.fail("AXI R changed while stalled");
    b_stalled = vif.bvalid && !vif.bready;
    b_stall_resp = vif.bresp;
    r_stalled = vif.rvalid && !vif.rready;
    r_stall_data = vif.rdata;
    r_stall_resp = vif.rresp;

    if (vif.bvalid && vif.bready) begin
      if (b_resp_q.size() == 0) begin
        sb.fail("AXI B without a write");
      end else begin
        logic [19:0] addr;
        logic [1:0] exp;
        addr = b_addr_q.pop_front();
        exp = b_resp_q.pop_front();
        if (vif.bresp !== exp) sb.fail($sformatf("write %05h: bresp %0d, expected %0d", addr, vif.bresp, exp));
      end
    end
    if (vif.rvalid && vif.rready) begin
      if (r_exp_q.size() == 0) begin
        sb.fail("AXI R without a read");
      end else begin
        logic [19:0] addr;
        read_exp_t exp;
        addr = r_addr_q.pop_front();
        exp = r_exp_q.pop_front();
        sb.n_reads++;
        if (exp.resp_known && vif.rresp !== exp.resp)
          sb.fail($sformatf("read %05h: rresp %0d, expected %0d", addr, vif.rresp, exp.resp));
        if (((vif.rdata ^ exp.data) & exp.mask) !== 32'd0)
          sb.fail($sformatf("read %05h: rdata %08h, expected %08h under mask %08h", addr, vif.rdata,
                            exp.data, exp.mask));
      end
    end
  endfunction

  // Register access
  task wr(logic [19:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil.write(addr, data, strb, resp);
  endtask

  task wr_resp(logic [19:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    axil.write(addr, data, strb, resp);
  endtask

  task rd(logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(addr, data, resp);
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  task wait_blocks(int unsigned n);
    int unsigned target;
    target = model.blocks_handed + n;
    while (model.blocks_handed < target) @(posedge vif.clk);
  endtask

  // Late in a block: every slot of the last hand-over has loaded and finished
  // Each call waits for a window of its own, from its start
  task wait_late_window();
    forever begin
      int unsigned offset;
      @(posedge vif.clk);
      offset = int'(model.sample_count % BLOCK_SAMPLES);
      if (offset == LATE_OFFSET_FIRST && model.blocks_handed > 0 && longint'(model.fill_block()) != window_block &&
          cycle - handover_cycle >= 4600 && cycle - handover_cycle <= 4800)
        break;
    end
    window_block = longint'(model.fill_block());
  endtask

  // Early in a block, away from hand-overs and late windows
  task wait_offset(int unsigned offset);
    do @(posedge vif.clk);
    while (int'(model.sample_count % BLOCK_SAMPLES) != offset);
  endtask

  // Intake on, samples flowing from the current count
  task start_intake();
    sample_on = 1'b0;
    wait_cycles(4);
    wr(REG_CONTROL, 32'h1);
    wait_cycles(4);
    sample_phase = 0;
    sample_on = 1'b1;
  endtask

  task stop_samples();
    sample_on = 1'b0;
    wait_cycles(4);
  endtask

  // Stop samples, let the engines, loop processor and stream finish, then check
  task drain();
    int unsigned quiet;
    stop_samples();
    wait_cycles(6000);
    quiet = 0;
    while (quiet < 400) begin
      @(posedge vif.clk);
      if (vif.tvalid) quiet = 0;
      else quiet++;
    end
    model.settled = 1'b1;
    sb.check_drained();
  endtask

  // irq pin against the model, at a quiet time
  task check_irq(string where);
    wait_cycles(4);
    if (vif.irq !== model.irq_level())
      sb.fail($sformatf("%s: irq %b, expected %b (status %05b enable %05b)", where, vif.irq,
                        model.irq_level(), model.irq_status(), model.irq_enable));
  endtask
endclass
