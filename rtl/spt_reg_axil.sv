// AXI4-Lite slave front end

module spt_reg_axil
  import spt_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [AXI_ADDR_W-1:0] s_axil_awaddr,
    input  logic [AXI_DATA_W-1:0] s_axil_wdata,
    input  logic [AXI_STRB_W-1:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [AXI_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [AXI_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic                       req_valid,
    output logic                       req_write,
    output logic      [AXI_ADDR_W-1:0] req_addr,
    output logic      [AXI_DATA_W-1:0] req_wdata,
    output logic      [AXI_STRB_W-1:0] req_wstrb,
    input  logic                       req_done,
    input  axi_resp_e                  req_resp,
    input  logic      [AXI_DATA_W-1:0] req_rdata
);

  logic                       aw_full_q;
  logic      [AXI_ADDR_W-1:0] aw_addr_q;
  logic                       w_full_q;
  logic      [AXI_DATA_W-1:0] w_data_q;
  logic      [AXI_STRB_W-1:0] w_strb_q;
  logic                       ar_full_q;
  logic      [AXI_ADDR_W-1:0] ar_addr_q;

  logic                       bvalid_q;
  axi_resp_e                  bresp_q;
  logic                       rvalid_q;
  axi_resp_e                  rresp_q;
  logic      [AXI_DATA_W-1:0] rdata_q;

  logic                       busy_q;
  logic                       busy_write_q;

  logic                       aw_take;
  logic                       w_take;
  logic                       ar_take;
  logic                       b_done;
  logic                       r_done;
  logic                       write_ready;
  logic                       write_coming;
  logic                       read_ready;

  // Hold one address and one data word of each kind until answered
  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_done = s_axil_bvalid && s_axil_bready;
  assign r_done = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      ar_full_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (b_done) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (b_done) begin
        w_full_q <= 1'b0;
      end
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end else if (r_done) begin
        ar_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // Perform a write ahead of a read that is ready in the same cycle
  assign write_ready  = aw_full_q && w_full_q && !bvalid_q;
  assign write_coming = (aw_full_q || aw_take) && (w_full_q || w_take) && !bvalid_q;
  assign read_ready   = ar_full_q && !rvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      busy_write_q <= 1'b0;
    end else if (busy_q) begin
      if (req_done) begin
        busy_q <= 1'b0;
      end
    end else if (write_ready) begin
      busy_q <= 1'b1;
      busy_write_q <= 1'b1;
    end else if (read_ready && !write_coming) begin
      busy_q <= 1'b1;
      busy_write_q <= 1'b0;
    end
  end

  assign req_valid = busy_q;
  assign req_write = busy_write_q;
  assign req_addr  = busy_write_q ? aw_addr_q : ar_addr_q;
  assign req_wdata = w_data_q;
  assign req_wstrb = w_strb_q;

  // Return the response of the finished access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      if (busy_q && req_done && busy_write_q) begin
        bvalid_q <= 1'b1;
      end else if (b_done) begin
        bvalid_q <= 1'b0;
      end
      if (busy_q && req_done && !busy_write_q) begin
        rvalid_q <= 1'b1;
      end else if (r_done) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && req_done) begin
      if (busy_write_q) begin
        bresp_q <= req_resp;
      end else begin
        rresp_q <= req_resp;
        rdata_q <= req_rdata;
      end
    end
  end

  assign s_axil_bvalid = rst_n && bvalid_q;
  assign s_axil_bresp  = bresp_q;
  assign s_axil_rvalid = rst_n && rvalid_q;
  assign s_axil_rresp  = rresp_q;
  assign s_axil_rdata  = rdata_q;

endmodule
