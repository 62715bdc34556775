// NCO updates to one engine

interface spt_upd_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic     valid;
  nco_upd_t upd;

  modport lp (
    output valid,
    output upd
  );

  modport engine (
    input valid,
    input upd
  );

  modport monitor (
    input valid,
    input upd
  );

endinterface
