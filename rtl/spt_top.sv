// Sampit-BB top level

module spt_top #(
    parameter int unsigned NUM_ENGINES = 8,
    parameter bit VEVL_ENABLE = 1,
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // samples
    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [19:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [19:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // AXI4-Stream records
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,

    output logic irq
);

  logic unused_prot;

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if meas_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_host_if host_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_dump_if dump_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if upd_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_lpcfg_if lpcfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_stat_if stat_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if rec_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_ctl_if ctl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Protection attributes are accepted and ignored
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  spt_smp u_smp (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_i    (sample_i),
      .sample_q    (sample_q),
      .block       (block_bus),
      .ctl         (ctl_bus)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    spt_engine #(
        .ENGINE_INDEX    (e),
        .VEVL_ENABLE     (VEVL_ENABLE),
        .SECONDARY_ENABLE(SECONDARY_ENABLE)
    ) u_engine (
        .clk  (clk),
        .rst_n(rst_n),
        .block(block_bus),
        .meas (meas_bus),
        .host (host_bus[e]),
        .dump (dump_bus[e]),
        .upd  (upd_bus[e])
    );
  end

  spt_lp #(
      .NUM_ENGINES(NUM_ENGINES),
      .VEVL_ENABLE(VEVL_ENABLE)
  ) u_lp (
      .clk  (clk),
      .rst_n(rst_n),
      .dump (dump_bus),
      .upd  (upd_bus),
      .cfg  (lpcfg_bus),
      .stat (stat_bus),
      .rec  (rec_bus)
  );

  spt_meas u_meas (
      .clk          (clk),
      .rst_n        (rst_n),
      .block        (block_bus),
      .meas         (meas_bus),
      .rec          (rec_bus),
      .ctl          (ctl_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  spt_reg #(
      .NUM_ENGINES     (NUM_ENGINES),
      .VEVL_ENABLE     (VEVL_ENABLE),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_reg (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .host          (host_bus),
      .lpcfg         (lpcfg_bus),
      .stat          (stat_bus),
      .ctl           (ctl_bus),
      .irq           (irq)
  );

endmodule
