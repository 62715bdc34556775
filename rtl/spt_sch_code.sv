// Code RAM with host arbitration

module spt_sch_code
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // datapath reads of the running slot
    input  logic [          SLOT_W-1:0] slot,
    input  logic                        engine_rd,
    input  logic [CODE_WORD_ADDR_W-1:0] engine_addr,
    output logic                        engine_rvalid,

    // host access
    input  logic                   host_req,
    input  logic                   host_write,
    input  logic [CODE_ADDR_W-1:0] host_addr,
    input  logic [           31:0] host_wdata,
    input  logic                   host_inject,
    output logic                   host_grant,
    output logic                   host_rvalid,

    // read word, shared by both
    output logic [31:0] rdata,
    output logic        rerr
);

  localparam int unsigned RAM_W = 33;
  localparam int unsigned RAM_DEPTH = CHANNELS_PER_ENGINE << CODE_WORD_ADDR_W;

  logic                   ram_en;
  logic                   ram_we;
  logic [CODE_ADDR_W-1:0] ram_addr;
  logic [      RAM_W-1:0] ram_wdata;
  logic [      RAM_W-1:0] ram_rdata;
  logic                   engine_pending;
  logic                   host_pending;
  logic                   host_req_q;
  logic                   host_write_q;
  logic [CODE_ADDR_W-1:0] host_addr_q;
  logic [      RAM_W-1:0] host_word_q;

  // Register the host request beside the macros
  // The host holds its request until the grant, so the copy is dropped once granted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_req_q <= 1'b0;
    end else begin
      host_req_q <= host_req && !host_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (host_req) begin
      host_write_q <= host_write;
      host_addr_q  <= host_addr;
      host_word_q  <= {(^host_wdata) ^ host_inject, host_wdata};
    end
  end

  // Grant the host a cycle the engine leaves free
  assign host_grant = host_req_q && !engine_rd;
  assign ram_en     = engine_rd || host_req_q;
  assign ram_we     = host_grant && host_write_q;
  assign ram_addr   = engine_rd ? {slot, engine_addr} : host_addr_q;
  assign ram_wdata  = host_word_q;

  spt_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Track reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_pending <= 1'b0;
      host_pending <= 1'b0;
      engine_rvalid <= 1'b0;
      host_rvalid <= 1'b0;
    end else begin
      engine_pending <= engine_rd;
      host_pending <= host_grant && !host_write_q;
      engine_rvalid <= engine_pending;
      host_rvalid <= host_pending;
    end
  end

  // Register the word and check its parity
  always_ff @(posedge clk) begin
    if (engine_pending || host_pending) begin
      rdata <= ram_rdata[31:0];
      rerr  <= ^ram_rdata;
    end
  end

endmodule
