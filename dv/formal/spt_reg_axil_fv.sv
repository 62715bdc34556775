// Formal harness of the AXI4-Lite front end

module spt_reg_axil_fv
  import spt_reg_pkg::*;
#(
    parameter int unsigned DONE_LIMIT  = 4,
    parameter int unsigned WRITE_BOUND = 9,
    parameter int unsigned READ_BOUND  = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_axil_awvalid,
    input logic [AXI_ADDR_W-1:0] s_axil_awaddr,
    input logic [AXI_DATA_W-1:0] s_axil_wdata,
    input logic [AXI_STRB_W-1:0] s_axil_wstrb,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_bready,
    input logic                  s_axil_arvalid,
    input logic [AXI_ADDR_W-1:0] s_axil_araddr,
    input logic                  s_axil_rready,

    input logic                  req_done,
    input axi_resp_e             req_resp,
    input logic [AXI_DATA_W-1:0] req_rdata
);

  logic                  start_q = 1'b1;
  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [AXI_DATA_W-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  req_valid;
  logic                  req_write;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [AXI_DATA_W-1:0] req_wdata;
  logic [AXI_STRB_W-1:0] req_wstrb;

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start : assume property (@(posedge clk) !start_q || !rst_n);

  spt_reg_axil u_dut (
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
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .req_wstrb     (req_wstrb),
      .req_done      (req_done),
      .req_resp      (req_resp),
      .req_rdata     (req_rdata)
  );

  spt_reg_axil_props #(
      .DONE_LIMIT (DONE_LIMIT),
      .WRITE_BOUND(WRITE_BOUND),
      .READ_BOUND (READ_BOUND)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .req_valid     (req_valid),
      .req_done      (req_done)
  );

endmodule
