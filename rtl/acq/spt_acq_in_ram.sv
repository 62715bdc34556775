// Snapshot RAM and its port arbitration

module spt_acq_in_ram
  import spt_acq_pkg::*;
#(
    parameter int unsigned SNAP_WORDS = 32768,
    parameter int unsigned ADDR_W     = $clog2(SNAP_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // capture writes, one word every four outputs at most
    input  logic                   wr_valid,
    input  logic                   wr_last,
    input  logic [     ADDR_W-1:0] wr_addr,
    input  logic [SNAP_WORD_W-1:0] wr_data,
    output logic                   wr_done,

    // sequencer reads, never held
    input  logic                   rd_en,
    input  logic [     ADDR_W-1:0] rd_addr,
    output logic                   rd_valid,
    output logic [SNAP_WORD_W-1:0] rd_data,

    // host reads, served in free cycles
    input  logic                   host_req,
    input  logic [     ADDR_W-1:0] host_addr,
    output logic                   host_ack,
    output logic                   host_valid,
    output logic [SNAP_WORD_W-1:0] host_data
);

  logic                   wr_pending_q;
  logic                   wr_last_q;
  logic [     ADDR_W-1:0] wr_addr_q;
  logic [SNAP_WORD_W-1:0] wr_data_q;
  logic                   wr_go;
  logic                   ram_en;
  logic [     ADDR_W-1:0] ram_addr;
  logic [SNAP_WORD_W-1:0] ram_rdata;
  logic                   rd_pending_q;
  logic                   host_pending_q;
  logic                   rd_valid_q;
  logic                   host_valid_q;
  logic [SNAP_WORD_W-1:0] data_q;
  logic                   wr_done_q;

  // Hold a finished word until the sequencer leaves the port free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pending_q <= 1'b0;
    end else if (wr_valid) begin
      wr_pending_q <= 1'b1;
    end else if (wr_go) begin
      wr_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_last_q <= wr_last;
      wr_addr_q <= wr_addr;
      wr_data_q <= wr_data;
    end
  end

  // Order the port: sequencer, capture, host
  assign wr_go = wr_pending_q && !rd_en;
  assign host_ack = host_req && !rd_en && !wr_pending_q;
  assign ram_en = rd_en || wr_go || host_ack;
  assign ram_addr = rd_en ? rd_addr : wr_go ? wr_addr_q : host_addr;

  spt_ram_sp #(
      .WIDTH(SNAP_WORD_W),
      .DEPTH(SNAP_WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (wr_go),
      .addr (ram_addr),
      .wdata(wr_data_q),
      .rdata(ram_rdata)
  );

  // Register the word read, two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_q <= 1'b0;
      host_pending_q <= 1'b0;
      rd_valid_q <= 1'b0;
      host_valid_q <= 1'b0;
      wr_done_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_en;
      host_pending_q <= host_ack;
      rd_valid_q <= rd_pending_q;
      host_valid_q <= host_pending_q;
      wr_done_q <= wr_go && wr_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending_q || host_pending_q) begin
      data_q <= ram_rdata;
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_data = data_q;
  assign host_valid = host_valid_q;
  assign host_data = data_q;
  assign wr_done = wr_done_q;

endmodule
