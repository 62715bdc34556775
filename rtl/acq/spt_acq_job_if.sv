// Job hand-over from the registers to the sequencer

interface spt_acq_job_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Accepted START and ABORT
  logic                          push;
  job_t                          job;
  logic                          abort;

  // Queue and job state
  logic [1:0]                    queued;
  logic                          running;
  logic [TAG_W-1:0]              running_tag;
  logic [BIN_W-1:0]              running_bin;
  job_t                          current;

  modport host (
    output push,
    output job,
    output abort,
    input  queued,
    input  running,
    input  running_tag,
    input  running_bin
  );

  modport sequencer (
    input  push,
    input  job,
    input  abort,
    output queued,
    output running,
    output running_tag,
    output running_bin,
    output current
  );

  modport observer (
    input running,
    input current
  );

endinterface
