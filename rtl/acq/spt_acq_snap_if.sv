// Sequencer reads of the snapshot

interface spt_acq_snap_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Data returns exactly two cycles after rd_en
  logic                    rd_en;
  logic [15:0]             rd_addr;
  logic                    rd_valid;
  logic [SNAP_WORD_W-1:0]  rd_data;

  modport reader (
    output rd_en,
    output rd_addr,
    input  rd_valid,
    input  rd_data
  );

  modport store (
    input  rd_en,
    input  rd_addr,
    output rd_valid,
    output rd_data
  );

endinterface
