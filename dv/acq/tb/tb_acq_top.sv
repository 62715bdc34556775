// Acquisition engine testbench

module tb_acq_top #(
  parameter int N_MAX = 32768,
  parameter int SNAP_SAMPLES = 131072
);
  import spt_acq_pkg::*;
  import spt_acq_model_pkg::*;
  import spt_acq_tb_pkg::*;

  logic clk;
  spt_acq_tb_if tif (.clk(clk));
  acq_env  env;
  acq_test test;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  spt_acq_top #(
    .N_MAX(N_MAX),
    .SNAP_SAMPLES(SNAP_SAMPLES)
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

  initial begin
    string name;
    longint unsigned seed;
    longint unsigned limit;
    tif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "regs";
    seed = {$urandom, $urandom};
    env = new(tif, N_MAX, SNAP_SAMPLES, seed);
    env.idle_pins();
    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $finish;
    end
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = test.max_cycles;
    $display("test %s: N_MAX %0d SNAP_SAMPLES %0d, watchdog %0d cycles", name, N_MAX, SNAP_SAMPLES, limit);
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

    // Every job seen must have been expected and compared
    env.sb.compare_pending();
    if (env.sb.expected.size() != 0) env.sb.fail($sformatf("%0d expected jobs gave no summary", env.sb.expected.size()));
    if (env.sb.open_beats.size() != 0)
      env.sb.fail($sformatf("%0d bin records with no summary", env.sb.open_beats.size() / RECORD_BEATS));
    foreach (env.mon.messages[k]) env.sb.errors++;
    if (env.model.error_count != 0) env.sb.fail($sformatf("the model reported %0d errors", env.model.error_count));
    $display("test %s: %0d cycles, %0d samples, %0d records, %0d summaries, %0d reads, %0d writes, %0d checks", name,
             env.cycle, env.accepted, env.mon.records_seen, env.sb.summaries, env.axil.reads, env.axil.writes,
             env.sb.checks);
    if (env.sb.errors == 0 && env.sb.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", env.sb.errors);
    $finish;
  end
endmodule
