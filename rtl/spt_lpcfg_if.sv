// Configuration and session delivery to the loop processor

interface spt_lpcfg_if
  import spt_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                  cfg_valid;
  logic [CHANNEL_W-1:0]  cfg_channel;
  logic                  cfg_bank;
  logic [CFG_WORD_W-1:0] cfg_word;
  logic [31:0]           cfg_data;

  logic                  sess_valid;
  logic [CHANNEL_W-1:0]  sess_channel;
  logic [SESSION_W-1:0]  sess_tag;
  logic                  sess_running;
  logic [GEN_W-1:0]      sess_gen;

  modport reg_side (
    output cfg_valid,
    output cfg_channel,
    output cfg_bank,
    output cfg_word,
    output cfg_data,
    output sess_valid,
    output sess_channel,
    output sess_tag,
    output sess_running,
    output sess_gen
  );

  modport lp (
    input cfg_valid,
    input cfg_channel,
    input cfg_bank,
    input cfg_word,
    input cfg_data,
    input sess_valid,
    input sess_channel,
    input sess_tag,
    input sess_running,
    input sess_gen
  );

endinterface
