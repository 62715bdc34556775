// Sample intake proof block

module spt_pnr_smp
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // samples
    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,

    // intake control
    input  logic                      intake_en,
    input  logic                      count_wr_lo,
    input  logic                      count_wr_hi,
    input  logic [              31:0] count_wdata,
    output logic [SAMPLE_COUNT_W-1:0] sample_count,

    // block broadcast
    output logic                   wr_en,
    output logic [ BUF_ADDR_W-1:0] wr_addr,
    output logic [ BUF_WORD_W-1:0] wr_data,
    output logic                   block_ready,
    output logic [BLOCK_TAG_W-1:0] block_tag,
    output logic [    POWER_W-1:0] power_avg
);

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_ctl_if ctl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_smp u_smp (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_i    (sample_i),
      .sample_q    (sample_q),
      .block       (block_bus.intake),
      .ctl         (ctl_bus.smp)
  );

  // Bring the interfaces out flat
  assign ctl_bus.intake_en   = intake_en;
  assign ctl_bus.count_wr_lo = count_wr_lo;
  assign ctl_bus.count_wr_hi = count_wr_hi;
  assign ctl_bus.count_wdata = count_wdata;
  assign sample_count        = ctl_bus.sample_count;
  assign wr_en               = block_bus.wr_en;
  assign wr_addr             = block_bus.wr_addr;
  assign wr_data             = block_bus.wr_data;
  assign block_ready         = block_bus.block_ready;
  assign block_tag           = block_bus.block_tag;
  assign power_avg           = block_bus.power_avg;

endmodule
