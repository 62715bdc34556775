// Code banks: host access and replica stream

interface spt_acq_code_if
  import spt_acq_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Host access through the code window
  logic                          host_req;
  logic                          host_we;
  logic                          host_bank;
  logic [CODE_WORD_ADDR_W-1:0]   host_addr;
  logic [CODE_WORD_W-1:0]        host_wdata;
  logic                          parity_invert;
  logic                          host_ack;
  logic                          host_rvalid;
  logic [CODE_WORD_W-1:0]        host_rdata;
  logic                          host_rerror;

  // Replica request and stream
  logic                          replica_start;
  logic                          replica_busy;
  logic                          replica_valid;
  logic                          replica_zero;
  logic                          replica_negative;
  logic                          replica_last;
  // A parity error pulses no later than the replica's last sample
  logic                          parity_error;

  modport host (
    output host_req,
    output host_we,
    output host_bank,
    output host_addr,
    output host_wdata,
    output parity_invert,
    input  host_ack,
    input  host_rvalid,
    input  host_rdata,
    input  host_rerror
  );

  modport sequencer (
    output replica_start,
    input  replica_busy,
    input  replica_valid,
    input  replica_zero,
    input  replica_negative,
    input  replica_last,
    input  parity_error
  );

  modport bank (
    input  host_req,
    input  host_we,
    input  host_bank,
    input  host_addr,
    input  host_wdata,
    input  parity_invert,
    output host_ack,
    output host_rvalid,
    output host_rdata,
    output host_rerror,
    input  replica_start,
    output replica_busy,
    output replica_valid,
    output replica_zero,
    output replica_negative,
    output replica_last,
    output parity_error
  );

endinterface
