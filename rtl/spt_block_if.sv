// Sample intake broadcast

interface spt_block_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                          wr_en;
  logic [BUF_ADDR_W-1:0]         wr_addr;
  logic [BUF_WORD_W-1:0]         wr_data;
  logic                          block_ready;
  logic [BLOCK_TAG_W-1:0]        block_tag;
  logic [POWER_W-1:0]            power_avg;

  modport intake (
    output wr_en,
    output wr_addr,
    output wr_data,
    output block_ready,
    output block_tag,
    output power_avg
  );

  modport engine (
    input wr_en,
    input wr_addr,
    input wr_data,
    input block_ready,
    input block_tag,
    input power_avg
  );

  modport observer (
    input block_ready,
    input block_tag,
    input power_avg
  );

endinterface
