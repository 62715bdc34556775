// Acquisition AXI4-Lite front end

module spt_acq_reg_axil
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic                   req_valid,
    output logic                   req_write,
    output logic [AXIL_ADDR_W-1:0] req_addr,
    output logic [           31:0] req_wdata,
    output logic [            3:0] req_wstrb,
    input  logic                   req_done,
    input  logic                   req_error,
    input  logic [           31:0] req_rdata
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_held_q;
  logic [           31:0] w_data_q;
  logic [            3:0] w_strb_q;
  logic                   ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;

  logic                   active_q;
  logic                   active_write_q;
  logic                   bvalid_q;
  logic                   berror_q;
  logic                   rvalid_q;
  logic                   rerror_q;
  logic [           31:0] rdata_q;

  logic                   aw_take;
  logic                   w_take;
  logic                   ar_take;
  logic                   b_take;
  logic                   r_take;
  logic                   write_ready;
  logic                   write_arriving;
  logic                   read_ready;

  // Accept one address and one data word of each kind
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_arready = rst_n && !ar_held_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign r_take = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (b_take) begin
        aw_held_q <= 1'b0;
      end

      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (b_take) begin
        w_held_q <= 1'b0;
      end

      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (r_take) begin
        ar_held_q <= 1'b0;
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

  // Pick the next access, a write ahead of a read that is ready with it
  assign write_ready = aw_held_q && w_held_q && !bvalid_q;
  assign write_arriving = (aw_held_q || aw_take) && (w_held_q || w_take) && !bvalid_q;
  assign read_ready = ar_held_q && !rvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      active_write_q <= 1'b0;
    end else if (active_q) begin
      if (req_done) begin
        active_q <= 1'b0;
      end
    end else if (write_ready) begin
      active_q <= 1'b1;
      active_write_q <= 1'b1;
    end else if (read_ready && !write_arriving) begin
      active_q <= 1'b1;
      active_write_q <= 1'b0;
    end
  end

  assign req_valid = active_q;
  assign req_write = active_write_q;
  assign req_addr  = active_write_q ? aw_addr_q : ar_addr_q;
  assign req_wdata = w_data_q;
  assign req_wstrb = w_strb_q;

  // Hold the response until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      if (active_q && req_done && active_write_q) begin
        bvalid_q <= 1'b1;
      end else if (b_take) begin
        bvalid_q <= 1'b0;
      end

      if (active_q && req_done && !active_write_q) begin
        rvalid_q <= 1'b1;
      end else if (r_take) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active_q && req_done) begin
      if (active_write_q) begin
        berror_q <= req_error;
      end else begin
        rerror_q <= req_error;
        rdata_q  <= req_rdata;
      end
    end
  end

  assign s_axil_bvalid = rst_n && bvalid_q;
  assign s_axil_bresp  = berror_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid = rst_n && rvalid_q;
  assign s_axil_rresp  = rerror_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata  = rdata_q;

endmodule
