// Measurement sample broadcast

interface spt_meas_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                    meas_valid;
  logic [SAMPLE_TAG_W-1:0] meas_sample;

  modport meas (
    output meas_valid,
    output meas_sample
  );

  modport engine (
    input meas_valid,
    input meas_sample
  );

endinterface
