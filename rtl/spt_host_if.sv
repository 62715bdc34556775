// Host access to one engine

interface spt_host_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // code RAM port
  logic                        code_req;
  logic                        code_write;
  logic [CODE_ADDR_W-1:0]      code_addr;
  logic [31:0]                 code_wdata;
  logic                        code_inject;
  logic                        code_grant;
  logic                        code_rvalid;
  logic [31:0]                 code_rdata;
  logic                        code_rerr;

  // command mailbox
  logic                        cmd_valid;
  host_cmd_t                   cmd;

  // channel events
  logic                        evt_valid;
  eng_event_t                  evt;

  modport host (
    output code_req,
    output code_write,
    output code_addr,
    output code_wdata,
    output code_inject,
    input  code_grant,
    input  code_rvalid,
    input  code_rdata,
    input  code_rerr,
    output cmd_valid,
    output cmd,
    input  evt_valid,
    input  evt
  );

  modport engine (
    input  code_req,
    input  code_write,
    input  code_addr,
    input  code_wdata,
    input  code_inject,
    output code_grant,
    output code_rvalid,
    output code_rdata,
    output code_rerr,
    input  cmd_valid,
    input  cmd,
    output evt_valid,
    output evt
  );

endinterface
