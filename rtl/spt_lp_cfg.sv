// Configuration RAM of the loop processor with its read sequencer

module spt_lp_cfg
  import spt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned WORDS = 7
) (
    input logic clk,
    input logic rst_n,

    // Word write, registered by the caller
    input logic                     wr_valid,
    input logic [    CHANNEL_W-1:0] wr_channel,
    input logic                     wr_bank,
    input logic [$clog2(WORDS)-1:0] wr_index,
    input logic [        WIDTH-1:0] wr_data,

    // Read of every word of one channel and bank
    input  logic                 rd_start,
    input  logic [CHANNEL_W-1:0] rd_channel,
    input  logic                 rd_bank,
    output logic                 rd_busy,

    output logic                     out_valid,
    output logic [$clog2(WORDS)-1:0] out_index,
    output logic [        WIDTH-1:0] out_data
);

  localparam int unsigned INDEX_W = $clog2(WORDS);
  localparam int unsigned ROW_W = $clog2(NUM_CHANNELS) + 1;
  localparam int unsigned DEPTH = (2 * NUM_CHANNELS) << INDEX_W;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(WORDS - 1);

  logic               reading_q;
  logic [  ROW_W-1:0] row_q;
  logic [INDEX_W-1:0] index_q;
  logic               read_go;
  logic [ ADDR_W-1:0] wr_addr;
  logic [ ADDR_W-1:0] rd_addr;

  logic               ram_en;
  logic [ ADDR_W-1:0] ram_addr;

  // Writes take the port, reads wait for a free cycle
  assign read_go  = reading_q && !wr_valid;
  assign wr_addr  = {ROW_W'({wr_channel, wr_bank}), wr_index};
  assign rd_addr  = {row_q, index_q};
  assign ram_en   = wr_valid || read_go;
  assign ram_addr = wr_valid ? wr_addr : rd_addr;

  // Step through the words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (rd_start) begin
        reading_q <= 1'b1;
      end else if (read_go && (index_q == LAST_INDEX)) begin
        reading_q <= 1'b0;
      end
      out_valid <= read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      row_q   <= ROW_W'({rd_channel, rd_bank});
      index_q <= '0;
    end else if (read_go) begin
      index_q <= index_q + 1'b1;
    end
    out_index <= index_q;
  end

  // The last word is written in the cycle after the last read, when rd_busy has fallen
  assign rd_busy = reading_q;

  spt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (wr_valid),
      .addr (ram_addr),
      .wdata(wr_data),
      .rdata(out_data)
  );

endmodule
