// Frame stream between the FFTs, multiplier and accumulator

interface spt_acq_stream_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                          valid;
  logic                          first;
  logic                          last;
  logic signed [FFT_W-1:0]       re;
  logic signed [FFT_W-1:0]       im;
  // The saturation fields of meta are final on the last beat only
  frame_meta_t                   meta;
  logic [SAT_COUNT_W-1:0]        sat_count;

  modport source (
    output valid,
    output first,
    output last,
    output re,
    output im,
    output meta,
    output sat_count
  );

  modport sink (
    input valid,
    input first,
    input last,
    input re,
    input im,
    input meta,
    input sat_count
  );

endinterface
