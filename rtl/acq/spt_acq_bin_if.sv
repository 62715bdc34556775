// Finished bins from the accumulator to the results unit

interface spt_acq_bin_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic          valid;
  bin_result_t   result;
  logic          frame_done;

  modport source (
    output valid,
    output result,
    output frame_done
  );

  modport sink (
    input valid,
    input result
  );

  modport observer (
    input frame_done
  );

endinterface
