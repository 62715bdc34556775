// Measurement records to the stream unit

interface spt_rec_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic      valid;
  meas_rec_t rec;

  modport lp (
    output valid,
    output rec
  );

  modport meas (
    input valid,
    input rec
  );

endinterface
