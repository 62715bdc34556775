// Gate-level netlist beside the RTL of the top-level testbench

// The netlist drives the testbench pins in place of the RTL. The RTL stays
// beside it because the testbench reads the dump and update buses inside
// spt_top, which a flat netlist no longer has. Every output of the netlist is
// compared with the RTL on each falling clock edge.
module spt_gate_twin (
  input logic        clk,
  input logic        rst_n,
  input logic        sample_valid,
  input logic [3:0]  sample_i,
  input logic [3:0]  sample_q,
  input logic        awvalid,
  input logic [19:0] awaddr,
  input logic [2:0]  awprot,
  input logic        wvalid,
  input logic [31:0] wdata,
  input logic [3:0]  wstrb,
  input logic        bready,
  input logic        arvalid,
  input logic [19:0] araddr,
  input logic [2:0]  arprot,
  input logic        rready,
  input logic        tready,
  input logic        rtl_awready,
  input logic        rtl_wready,
  input logic        rtl_bvalid,
  input logic [1:0]  rtl_bresp,
  input logic        rtl_arready,
  input logic        rtl_rvalid,
  input logic [31:0] rtl_rdata,
  input logic [1:0]  rtl_rresp,
  input logic        rtl_tvalid,
  input logic [63:0] rtl_tdata,
  input logic        rtl_tlast,
  input logic        rtl_irq
);
  localparam int MAX_REPORTS = 20;

  logic        awready;
  logic        wready;
  logic        bvalid;
  logic [1:0]  bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        tvalid;
  logic [63:0] tdata;
  logic        tlast;
  logic        irq;

  int unsigned mismatches;
  longint unsigned compared;

  spt_top_gate u_gate (
    .clk(clk),
    .rst_n(rst_n),
    .sample_valid(sample_valid),
    .sample_i(sample_i),
    .sample_q(sample_q),
    .s_axil_awvalid(awvalid),
    .s_axil_awready(awready),
    .s_axil_awaddr(awaddr),
    .s_axil_awprot(awprot),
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
    .s_axil_arprot(arprot),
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

  // Hand the netlist outputs to the testbench
  initial begin
    force tb_top.tif.awready = awready;
    force tb_top.tif.wready = wready;
    force tb_top.tif.bvalid = bvalid;
    force tb_top.tif.bresp = bresp;
    force tb_top.tif.arready = arready;
    force tb_top.tif.rvalid = rvalid;
    force tb_top.tif.rdata = rdata;
    force tb_top.tif.rresp = rresp;
    force tb_top.tif.tvalid = tvalid;
    force tb_top.tif.tdata = tdata;
    force tb_top.tif.tlast = tlast;
    force tb_top.tif.irq = irq;
    $display("gate twin: netlist outputs drive the testbench, RTL outputs are compared");
  end

  function automatic void mismatch(string message);
    mismatches++;
    if (mismatches <= MAX_REPORTS) $error("MISMATCH: gate twin at %0t: %s", $time, message);
  endfunction

  // Compare control outputs always and data while it is valid
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      logic [6:0] rtl_control;
      logic [6:0] gate_control;
      rtl_control = {rtl_awready, rtl_wready, rtl_arready, rtl_bvalid, rtl_rvalid, rtl_tvalid, rtl_irq};
      gate_control = {awready, wready, arready, bvalid, rvalid, tvalid, irq};
      compared++;
      if ($isunknown(gate_control) || gate_control !== rtl_control) begin
        mismatch($sformatf("control outputs (awready wready arready bvalid rvalid tvalid irq) netlist %b RTL %b",
                           gate_control, rtl_control));
      end
      if (rtl_bvalid === 1'b1 && bresp !== rtl_bresp) begin
        mismatch($sformatf("bresp netlist %b RTL %b", bresp, rtl_bresp));
      end
      if (rtl_rvalid === 1'b1 && {rresp, rdata} !== {rtl_rresp, rtl_rdata}) begin
        mismatch($sformatf("rresp rdata netlist %b %h RTL %b %h", rresp, rdata, rtl_rresp, rtl_rdata));
      end
      if (rtl_tvalid === 1'b1 && {tlast, tdata} !== {rtl_tlast, rtl_tdata}) begin
        mismatch($sformatf("tlast tdata netlist %b %h RTL %b %h", tlast, tdata, rtl_tlast, rtl_tdata));
      end
    end
  end

  final begin
    $display("gate twin: %0d cycles compared out of reset, %0d mismatches", compared, mismatches);
    if (compared == 0) $display("TEST FAILED: gate twin compared no cycle");
    else if (mismatches != 0) $display("TEST FAILED: gate twin found %0d mismatches", mismatches);
  end
endmodule

bind tb_top spt_gate_twin u_gate_twin (
  .clk(clk),
  .rst_n(tif.rst_n),
  .sample_valid(tif.sample_valid),
  .sample_i(tif.sample_i),
  .sample_q(tif.sample_q),
  .awvalid(tif.awvalid),
  .awaddr(tif.awaddr),
  .awprot(tif.awprot),
  .wvalid(tif.wvalid),
  .wdata(tif.wdata),
  .wstrb(tif.wstrb),
  .bready(tif.bready),
  .arvalid(tif.arvalid),
  .araddr(tif.araddr),
  .arprot(tif.arprot),
  .rready(tif.rready),
  .tready(tif.tready),
  .rtl_awready(u_dut.s_axil_awready),
  .rtl_wready(u_dut.s_axil_wready),
  .rtl_bvalid(u_dut.s_axil_bvalid),
  .rtl_bresp(u_dut.s_axil_bresp),
  .rtl_arready(u_dut.s_axil_arready),
  .rtl_rvalid(u_dut.s_axil_rvalid),
  .rtl_rdata(u_dut.s_axil_rdata),
  .rtl_rresp(u_dut.s_axil_rresp),
  .rtl_tvalid(u_dut.m_axis_tvalid),
  .rtl_tdata(u_dut.m_axis_tdata),
  .rtl_tlast(u_dut.m_axis_tlast),
  .rtl_irq(u_dut.irq)
);
