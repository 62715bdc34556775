// Sequencer to results unit: job events and record credits

interface spt_acq_res_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Job events
  logic                          job_start;
  logic                          job_end;
  end_cause_e                    cause;
  logic [SAMPLE_COUNT_W-1:0]     capture_start;

  // Code FFT saturations, from the multiplier
  logic                          code_sat_valid;
  logic [SAT_COUNT_W-1:0]        code_sat;

  // Record credits
  logic                          credit_take;
  logic                          credit_release;
  logic                          credit_avail;
  logic                          summary_done;

  modport sequencer (
    output job_start,
    output job_end,
    output cause,
    output capture_start,
    output credit_take,
    output credit_release,
    input  credit_avail,
    input  summary_done,
    input  code_sat_valid
  );

  modport multiplier (
    output code_sat_valid,
    output code_sat
  );

  modport results (
    input  job_start,
    input  job_end,
    input  cause,
    input  capture_start,
    input  code_sat_valid,
    input  code_sat,
    input  credit_take,
    input  credit_release,
    output credit_avail,
    output summary_done
  );

endinterface
