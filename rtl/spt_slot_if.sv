// Slot sequencer to replica and correlator

interface spt_slot_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // context load, one pulse a slot
  logic                    load;
  chan_ctx_t               ctx;
  logic [CHANNEL_W-1:0]    channel;
  logic [BLOCK_TAG_W-1:0]  block_tag;
  logic                    pend_valid;
  eng_cfg_t                pend_cfg;
  logic [GEN_W-1:0]        pend_gen;
  logic                    upd_valid;
  logic [31:0]             upd_code_rate;
  logic signed [31:0]      upd_carrier_rate;
  logic signed [33:0]      upd_code_step;
  logic                    meas_hit;
  logic [OFFSET_W-1:0]     meas_offset;
  logic                    primed;

  // sample stream
  logic                    smp_valid;
  logic                    smp_ready;
  logic [SAMPLE_W-1:0]     smp_data;
  logic [OFFSET_W-1:0]     smp_offset;

  // slot end
  logic                    kill;
  logic                    done;
  chan_ctx_t               ctx_out;

  // code RAM reads
  logic                        code_rd;
  logic [CODE_WORD_ADDR_W-1:0] code_rd_addr;
  logic                        code_rd_valid;
  logic [31:0]                 code_rd_data;
  logic                        code_rd_err;

  modport sch (
    output load,
    output ctx,
    output channel,
    output block_tag,
    output pend_valid,
    output pend_cfg,
    output pend_gen,
    output upd_valid,
    output upd_code_rate,
    output upd_carrier_rate,
    output upd_code_step,
    output meas_hit,
    output meas_offset,
    input  primed,
    output smp_valid,
    input  smp_ready,
    output smp_data,
    output smp_offset,
    output kill,
    input  done,
    input  ctx_out,
    input  code_rd,
    input  code_rd_addr,
    output code_rd_valid,
    output code_rd_data,
    output code_rd_err
  );

  modport datapath (
    input  load,
    input  ctx,
    input  channel,
    input  block_tag,
    input  pend_valid,
    input  pend_cfg,
    input  pend_gen,
    input  upd_valid,
    input  upd_code_rate,
    input  upd_carrier_rate,
    input  upd_code_step,
    input  meas_hit,
    input  meas_offset,
    output primed,
    input  smp_valid,
    output smp_ready,
    input  smp_data,
    input  smp_offset,
    input  kill,
    output done,
    output ctx_out,
    output code_rd,
    output code_rd_addr,
    input  code_rd_valid,
    input  code_rd_data,
    input  code_rd_err
  );

  modport monitor (
    input load,
    input ctx,
    input channel,
    input block_tag,
    input primed,
    input smp_valid,
    input smp_ready,
    input smp_offset,
    input kill,
    input done,
    input ctx_out
  );

endinterface
