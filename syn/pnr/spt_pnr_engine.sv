// Engine layout block

module spt_pnr_engine
  import spt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX     = 0,
    parameter bit          VEVL_ENABLE      = 1'b1,
    parameter bit          SECONDARY_ENABLE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // sample intake
    input logic                   wr_en,
    input logic [ BUF_ADDR_W-1:0] wr_addr,
    input logic [ BUF_WORD_W-1:0] wr_data,
    input logic                   block_ready,
    input logic [BLOCK_TAG_W-1:0] block_tag,
    input logic [    POWER_W-1:0] power_avg,

    // measurement sample
    input logic                    meas_valid,
    input logic [SAMPLE_TAG_W-1:0] meas_sample,

    // host access
    input  logic                   code_req,
    input  logic                   code_write,
    input  logic [CODE_ADDR_W-1:0] code_addr,
    input  logic [           31:0] code_wdata,
    input  logic                   code_inject,
    output logic                   code_grant,
    output logic                   code_rvalid,
    output logic [           31:0] code_rdata,
    output logic                   code_rerr,
    input  logic                   cmd_valid,
    input  host_cmd_t              cmd,
    output logic                   evt_valid,
    output eng_event_t             evt,

    // dump stream
    output logic      dump_valid,
    output dump_rec_t dump_rec,
    input  logic      dump_ready,

    // NCO updates
    input logic     upd_valid,
    input nco_upd_t upd
);

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if meas_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_host_if host_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_dump_if dump_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if upd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Sample intake
  assign block_bus.wr_en       = wr_en;
  assign block_bus.wr_addr     = wr_addr;
  assign block_bus.wr_data     = wr_data;
  assign block_bus.block_ready = block_ready;
  assign block_bus.block_tag   = block_tag;
  assign block_bus.power_avg   = power_avg;

  // Measurement sample
  assign meas_bus.meas_valid  = meas_valid;
  assign meas_bus.meas_sample = meas_sample;

  // Host access
  assign host_bus.code_req    = code_req;
  assign host_bus.code_write  = code_write;
  assign host_bus.code_addr   = code_addr;
  assign host_bus.code_wdata  = code_wdata;
  assign host_bus.code_inject = code_inject;
  assign code_grant           = host_bus.code_grant;
  assign code_rvalid          = host_bus.code_rvalid;
  assign code_rdata           = host_bus.code_rdata;
  assign code_rerr            = host_bus.code_rerr;
  assign host_bus.cmd_valid   = cmd_valid;
  assign host_bus.cmd         = cmd;
  assign evt_valid            = host_bus.evt_valid;
  assign evt                  = host_bus.evt;

  // Dump stream
  assign dump_valid     = dump_bus.valid;
  assign dump_rec       = dump_bus.rec;
  assign dump_bus.ready = dump_ready;

  // NCO updates
  assign upd_bus.valid = upd_valid;
  assign upd_bus.upd   = upd;

  spt_engine #(
      .ENGINE_INDEX    (ENGINE_INDEX),
      .VEVL_ENABLE     (VEVL_ENABLE),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .block(block_bus),
      .meas (meas_bus),
      .host (host_bus),
      .dump (dump_bus),
      .upd  (upd_bus)
  );

endmodule
