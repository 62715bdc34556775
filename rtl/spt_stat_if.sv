// Loop processor status to the registers

interface spt_stat_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic       valid;
  lp_status_t status;

  modport lp (
    output valid,
    output status
  );

  modport reg_side (
    input valid,
    input status
  );

endinterface
