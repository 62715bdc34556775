// Top-level testbench

// The default build is the full-size block: every test names its engine count.
// A build that overrides NUM_ENGINES makes the Verilator front end read freed
// memory with the loop-processor checker bound, so the default stays at 8.
module tb_top #(
  parameter int NUM_ENGINES = 8,
  parameter bit VEVL_ENABLE = 1'b1,
  parameter bit SECONDARY_ENABLE = 1'b1
);
  import spt_pkg::*;
  import spt_model_pkg::*;
  import spt_tb_pkg::*;

  logic clk;
  spt_tb_if tif (.clk(clk));
  spt_env   env;
  spt_test  test;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  spt_top #(
    .NUM_ENGINES(NUM_ENGINES),
    .VEVL_ENABLE(VEVL_ENABLE),
    .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_dut (
    .clk(clk),
    .rst_n(tif.rst_n),
    .sample_valid(tif.sample_valid),
    .sample_i(tif.sample_i),
    .sample_q(tif.sample_q),
    .s_axil_awvalid(tif.awvalid),
    .s_axil_awready(tif.awready),
    .s_axil_awaddr(tif.awaddr),
    .s_axil_awprot(tif.awprot),
    .s_axil_wvalid(tif.wvalid),
    .s_axil_wready(tif.wready),
    .s_axil_wdata(tif.wdata),
    .s_axil_wstrb(tif.wstrb),
    .s_axil_bvalid(tif.bvalid),
    .s_axil_bready(tif.bready),
    .s_axil_bresp(tif.bresp),
    .s_axil_arvalid(tif.arvalid),
    .s_axil_arready(tif.arready),
    .s_axil_araddr(tif.araddr),
    .s_axil_arprot(tif.arprot),
    .s_axil_rvalid(tif.rvalid),
    .s_axil_rready(tif.rready),
    .s_axil_rdata(tif.rdata),
    .s_axil_rresp(tif.rresp),
    .m_axis_tvalid(tif.tvalid),
    .m_axis_tready(tif.tready),
    .m_axis_tdata(tif.tdata),
    .m_axis_tlast(tif.tlast),
    .irq(tif.irq)
  );

  // Block tag, slot load and end, and updates for the timing checks
  assign tif.block_tag = u_dut.block_bus.block_tag;
  for (genvar e = 0; e < 8; e++) begin : g_probe
    if (e < NUM_ENGINES) begin : g_on
      assign tif.slot_load[e] = u_dut.g_engine[e].u_engine.slot_bus.load;
      assign tif.slot_done[e] = u_dut.g_engine[e].u_engine.slot_bus.done;
      assign tif.slot_channel[e] = u_dut.g_engine[e].u_engine.slot_bus.channel;
      assign tif.slot_block[e] = u_dut.g_engine[e].u_engine.slot_bus.block_tag;
      assign tif.upd_valid[e] = u_dut.upd_bus[e].valid;
      assign tif.upd_slot[e] = u_dut.upd_bus[e].upd.slot;
      assign tif.upd_apply[e] = u_dut.upd_bus[e].upd.apply_block;
    end else begin : g_off
      assign tif.slot_load[e] = 1'b0;
      assign tif.slot_done[e] = 1'b0;
      assign tif.slot_channel[e] = '0;
      assign tif.slot_block[e] = '0;
      assign tif.upd_valid[e] = 1'b0;
      assign tif.upd_slot[e] = '0;
      assign tif.upd_apply[e] = '0;
    end
  end

  // Internal boundaries: dumps and markers (valid and ready), updates (valid)
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_bus
    always @(posedge clk) begin
      if (env != null && tif.rst_n) begin
        if (u_dut.dump_bus[e].valid && u_dut.dump_bus[e].ready) env.sb.dump_seen(e, u_dut.dump_bus[e].rec);
        if (u_dut.upd_bus[e].valid) env.sb.upd_seen(e, u_dut.upd_bus[e].upd);
      end
    end
  end

`ifdef SPT_C_HEADER
  // C program of the register-header test and the testbench calls it makes
  import "DPI-C" context task spt_c_header_main(output int result);
  export "DPI-C" task axil_write;
  export "DPI-C" task axil_read;
  export "DPI-C" task wait_blocks;
  export "DPI-C" task samples_on;
  export "DPI-C" function sv_value;
  export "DPI-C" function sv_code_word;
  export "DPI-C" function sv_sec_word;
  export "DPI-C" function c_note;

  task automatic axil_write(input int addr, input int data, output int resp);
    logic [1:0] r;
    env.wr_resp(20'(addr), data, 4'hF, r);
    resp = int'(r);
  endtask

  task automatic axil_read(input int addr, output int data, output int resp);
    logic [31:0] d;
    logic [1:0] r;
    env.axil.read(20'(addr), d, r);
    data = d;
    resp = int'(r);
  endtask

  task automatic wait_blocks(input int blocks);
    env.wait_blocks(blocks);
  endtask

  task automatic samples_on();
    env.wait_cycles(4);
    env.sample_phase = 0;
    env.sample_on = 1'b1;
  endtask

  function automatic int sv_value(input string name);
    if (!spt_c_port::values.exists(name)) begin
      env.sb.fail($sformatf("C program asks for an unknown value %s", name));
      return 0;
    end
    return spt_c_port::values[name];
  endfunction

  function automatic int sv_code_word(input int word);
    return spt_c_port::code[word];
  endfunction

  function automatic int sv_sec_word(input int word);
    return spt_c_port::sec[word];
  endfunction

  function automatic void c_note(input string msg);
    $display("[cycle %0d] c_header (C): %s", env.cycle, msg);
  endfunction

  initial begin
    int result;
    spt_c_port::attached = 1'b1;
    while (!spt_c_port::request) @(posedge clk);
    spt_c_header_main(result);
    spt_c_port::errors = result;
    spt_c_port::done = 1'b1;
  end
`endif

  initial begin
    string name;
    longint seed;
    longint unsigned limit;
    tif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "regs";
    seed = {$urandom, $urandom};
    env = new(tif, NUM_ENGINES, VEVL_ENABLE, SECONDARY_ENABLE, seed);
    env.idle_pins();
    env.model.trace_lp = $test$plusargs("TRACE_LP");
    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $fatal(1, "unknown test %s", name);
    end
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = test.max_cycles;
    $display("test %s: NUM_ENGINES %0d VEVL_ENABLE %0d SECONDARY_ENABLE %0d, watchdog %0d cycles", name,
             NUM_ENGINES, VEVL_ENABLE, SECONDARY_ENABLE, limit);
    fork
      env.run();
    join_none
    fork
      test.run();
      begin
        while (env.cycle < limit) @(posedge clk);
        env.sb.fail($sformatf("watchdog: test still running after %0d cycles", limit));
      end
    join_any
    $display("test %s: %0d cycles, %0d blocks, %0d dump-bus records, %0d updates, %0d stream records, %0d reads, %0d writes",
             name, env.cycle, env.model.blocks_handed, env.sb.n_dumps, env.sb.n_updates, env.sb.n_records,
             env.sb.n_reads, env.sb.n_writes);
    foreach (env.model.notes[k]) $display("model note: %s", env.model.notes[k]);
    if (env.sb.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", env.sb.errors);
    end
    $finish;
  end
endmodule
