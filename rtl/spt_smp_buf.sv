// Engine sample buffer

module spt_smp_buf
  import spt_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          spt_block_if.engine block,

    // scheduler read port
    input  logic                  rd_req,
    input  logic [BUF_ADDR_W-1:0] rd_addr,
    output logic                  rd_grant,
    output logic                  rd_valid,
    output logic [BUF_WORD_W-1:0] rd_data
);

  logic                  ram_en;
  logic [BUF_ADDR_W-1:0] ram_addr;

  // Give the intake write the port
  assign rd_grant = rd_req && !block.wr_en;
  assign ram_en   = block.wr_en || rd_req;
  assign ram_addr = block.wr_en ? block.wr_addr : rd_addr;

  spt_ram_sp #(
      .WIDTH(BUF_WORD_W),
      .DEPTH(BUF_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (block.wr_en),
      .addr (ram_addr),
      .wdata(block.wr_data),
      .rdata(rd_data)
  );

  // Flag the read word in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) rd_valid <= 1'b0;
    else rd_valid <= rd_grant;
  end

endmodule
