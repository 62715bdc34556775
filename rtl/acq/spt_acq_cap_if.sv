// Capture control, status and host snapshot reads

interface spt_acq_cap_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Capture command and settings
  logic                        start;
  logic                        timed;
  logic [SAMPLE_COUNT_W-1:0]   at;
  logic [17:0]                 len;
  logic [31:0]                 rate;
  logic [REQ_SHIFT_W-1:0]      shift;
  logic [4:0]                  pwr_log;
  logic                        pwr_restart;

  // Capture and intake status
  logic                        busy;
  logic                        snap_valid;
  logic [17:0]                 snap_len;
  logic [SAMPLE_COUNT_W-1:0]   start_sample;
  logic [31:0]                 sat_count;
  logic [SAMPLE_COUNT_W-1:0]   sample_count;
  logic [31:0]                 pwr_mean;
  logic [31:0]                 pwr_count;
  logic                        done;

  // Host snapshot read
  logic                        host_req;
  logic [15:0]                 host_addr;
  logic                        host_ack;
  logic                        host_valid;
  logic [SNAP_WORD_W-1:0]      host_data;

  modport reg_side (
    output start,
    output timed,
    output at,
    output len,
    output rate,
    output shift,
    output pwr_log,
    output pwr_restart,
    input  busy,
    input  snap_valid,
    input  snap_len,
    input  start_sample,
    input  sat_count,
    input  sample_count,
    input  pwr_mean,
    input  pwr_count,
    input  done,
    output host_req,
    output host_addr,
    input  host_ack,
    input  host_valid,
    input  host_data
  );

  modport intake (
    input  start,
    input  timed,
    input  at,
    input  len,
    input  rate,
    input  shift,
    input  pwr_log,
    input  pwr_restart,
    output busy,
    output snap_valid,
    output snap_len,
    output start_sample,
    output sat_count,
    output sample_count,
    output pwr_mean,
    output pwr_count,
    output done,
    input  host_req,
    input  host_addr,
    output host_ack,
    output host_valid,
    output host_data
  );

  modport observer (
    input busy,
    input snap_valid,
    input snap_len,
    input start_sample
  );

endinterface
