// Gate-level reset from unknown values

`timescale 1ns / 1ps

module tb_gate_reset #(
  parameter int NUM_ENGINES = 1,
  parameter bit VEVL_ENABLE = 1'b1,
  parameter bit SECONDARY_ENABLE = 1'b1,
  parameter int RESET_CYCLES = 16,
  parameter int IDLE_CYCLES = 2000
);
  localparam int CONTROL_OUTPUTS = 7;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic clk;
  logic rst_n;
  logic sample_valid;
  logic [3:0] sample_i;
  logic [3:0] sample_q;
  logic awvalid;
  logic awready;
  logic [19:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [19:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic tlast;
  logic irq;

  int errors;
  int cycle;

  // Netlist under test: its parameters were fixed at synthesis
  spt_top u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .sample_valid(sample_valid),
    .sample_i(sample_i),
    .sample_q(sample_q),
    .s_axil_awvalid(awvalid),
    .s_axil_awready(awready),
    .s_axil_awaddr(awaddr),
    .s_axil_awprot(3'b000),
    .s_axil_wvalid(wvalid),
    .s_axil_wready(wready),
    .s_axil_wdata(wdata),
    .s_axil_wstrb(wstrb),
    .s_axil_bvalid(bvalid),
    .s_axil_bready(bready),
    .s_axil_bresp(bresp),
    .s_axil_arvalid(arvalid),
    .s_axil_arready(arready),
    .s_axil_araddr(araddr),
    .s_axil_arprot(3'b000),
    .s_axil_rvalid(rvalid),
    .s_axil_rready(rready),
    .s_axil_rdata(rdata),
    .s_axil_rresp(rresp),
    .m_axis_tvalid(tvalid),
    .m_axis_tready(tready),
    .m_axis_tdata(tdata),
    .m_axis_tlast(tlast),
    .irq(irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [CONTROL_OUTPUTS-1:0] control_outputs();
    return {awready, wready, arready, bvalid, rvalid, tvalid, irq};
  endfunction

  function automatic string control_text();
    return $sformatf("awready %b wready %b arready %b bvalid %b rvalid %b tvalid %b irq %b", awready, wready,
                     arready, bvalid, rvalid, tvalid, irq);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("MISMATCH: cycle %0d: %s", cycle, message);
  endfunction

  // Read one register and compare it with its reset value
  // Handshakes are sampled at the falling edge to stay clear of the cells' zero-delay outputs.
  task automatic read_register(logic [19:0] address, logic [31:0] expected, string name);
    int waited;
    @(negedge clk);
    araddr = address;
    arvalid = 1'b1;
    rready = 1'b1;
    #0.1;
    waited = 0;
    while (arready !== 1'b1 && waited < 100) begin
      if ($isunknown(control_outputs())) fail($sformatf("read of %s: %s", name, control_text()));
      @(negedge clk);
      #0.1;
      waited++;
    end
    if (arready !== 1'b1) begin
      fail($sformatf("read of %s: address not taken after 100 cycles (%s)", name, control_text()));
      arvalid = 1'b0;
      rready = 1'b0;
      return;
    end

    // Wait for the response
    @(negedge clk);
    arvalid = 1'b0;
    #0.1;
    waited = 0;
    while (rvalid !== 1'b1 && waited < 100) begin
      if ($isunknown(control_outputs())) fail($sformatf("read of %s: %s", name, control_text()));
      @(negedge clk);
      #0.1;
      waited++;
    end
    if (rvalid !== 1'b1) begin
      fail($sformatf("read of %s: no response after 100 cycles (%s)", name, control_text()));
    end else if (rresp !== RESP_OKAY || rdata !== expected) begin
      fail($sformatf("read of %s: rdata %h rresp %b, want %h OKAY", name, rdata, rresp, expected));
    end else begin
      $display("[cycle %0d] %s reads %h", cycle, name, rdata);
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  initial begin
    logic [31:0] build_word;
    int known_from;
    errors = 0;
    cycle = 0;

    // Hold every input idle with the reset asserted
    rst_n = 1'b0;
    sample_valid = 1'b0;
    sample_i = '0;
    sample_q = '0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    tready = 1'b0;
    #0.1;
    $display("[cycle %0d] before the first edge: %s", cycle, control_text());
    $display("[cycle %0d] before the first edge: rdata %h tdata %h", cycle, rdata, tdata);
    if (!$isunknown({rdata, tdata})) fail("rdata and tdata known before the first edge: the start was not from x");

    // Check the outputs while the reset is held
    known_from = -1;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (known_from < 0 && !$isunknown(control_outputs())) known_from = cycle;
      if (control_outputs() !== '0) fail($sformatf("in reset: %s, want all 0", control_text()));
    end
    $display("[cycle %0d] in reset: %s, known from cycle %0d", cycle, control_text(), known_from);

    // Release the reset and stay idle
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control_outputs())) fail($sformatf("idle after reset: %s", control_text()));
      if ({bvalid, rvalid, tvalid, irq} !== 4'b0000) fail($sformatf("idle after reset: %s", control_text()));
    end
    $display("[cycle %0d] idle %0d cycles after reset: %s", cycle, IDLE_CYCLES, control_text());

    // Read registers with reset values of the specification
    build_word = 32'(NUM_ENGINES) | (32'(VEVL_ENABLE) << 8) | (32'(SECONDARY_ENABLE) << 9);
    read_register(20'h00000, 32'h0001_0100, "VERSION");
    read_register(20'h00004, build_word, "BUILD");
    read_register(20'h00008, 32'h0, "CONTROL");
    read_register(20'h00010, 32'h0, "SAMPLE_COUNT_LO");
    read_register(20'h00018, 32'h0, "FILL_BLOCK");
    read_register(20'h00020, 32'h0, "MEAS_PERIOD");
    repeat (20) begin
      @(negedge clk);
      if ($isunknown(control_outputs())) fail($sformatf("after the reads: %s", control_text()));
    end

    $display("gate reset: %0d mismatches", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
