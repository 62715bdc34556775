// Dump and marker stream of one engine

interface spt_dump_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic      valid;
  logic      ready;
  dump_rec_t rec;

  modport engine (
    output valid,
    output rec,
    input  ready
  );

  modport lp (
    input  valid,
    input  rec,
    output ready
  );

  modport monitor (
    input valid,
    input rec,
    input ready
  );

endinterface
