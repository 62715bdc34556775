// Configuration store of the loop processor, four RAMs read in parallel

module spt_lp_fetch
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    // Word writes from the registers
    input logic                  cfg_valid,
    input logic [ CHANNEL_W-1:0] cfg_channel,
    input logic                  cfg_bank,
    input logic [CFG_WORD_W-1:0] cfg_word,
    input logic [          31:0] cfg_data,

    // Read of one channel and bank
    input  logic                 rd_start,
    input  logic [CHANNEL_W-1:0] rd_channel,
    input  logic                 rd_bank,
    output logic                 rd_busy,

    // Mode and pull-in kappa of the channel and bank being read, at rd_start
    output logic       front_boc,
    output logic [7:0] front_pull,

    output logic                     base_valid,
    output logic  [BASE_INDEX_W-1:0] base_index,
    output logic  [            31:0] base_data,
    output logic                     track_valid,
    output logic  [COEF_INDEX_W-1:0] track_index,
    output coef_t                    track_data,
    output logic                     wide_valid,
    output logic  [COEF_INDEX_W-1:0] wide_index,
    output coef_t                    wide_data,
    output logic                     ext_valid,
    output logic  [ EXT_INDEX_W-1:0] ext_index,
    output logic  [            31:0] ext_data
);

  localparam int unsigned WORD_MODE = CH_MODE / 4;
  localparam int unsigned WORD_NOMINAL = CH_CODE_NOMINAL / 4;
  localparam int unsigned WORD_AID = CH_AID / 4;
  localparam int unsigned WORD_MON0 = CH_MON0 / 4;
  localparam int unsigned WORD_MON1 = CH_MON1 / 4;
  localparam int unsigned WORD_TRACK = CH_COEF_TRACK / 4;
  localparam int unsigned WORD_WIDE = CH_COEF_WIDE / 4;
  localparam int unsigned WORD_KAPPA = CH_KAPPA / 4;
  localparam int unsigned WORD_MON2 = CFG_WORDS + MON_MON2 / 4;
  localparam int unsigned WORD_REC0 = CFG_WORDS + MON_REC0 / 4;
  localparam int unsigned WORD_REC1 = CFG_WORDS + MON_REC1 / 4;
  localparam int unsigned WORD_MON3 = CFG_WORDS + MON_MON3 / 4;
  localparam int unsigned BANKS = 2 * NUM_CHANNELS;
  localparam int unsigned BANK_W = $clog2(BANKS);

  logic                           base_wr_q;
  logic                           track_wr_q;
  logic                           wide_wr_q;
  logic                           ext_wr_q;
  logic                           mode_wr_q;
  logic                           kappa_wr_q;
  logic        [ EXT_INDEX_W-1:0] ext_index_q;
  logic        [       BANKS-1:0] boc_q;
  logic        [             7:0] pull_q       [BANKS];
  logic        [   CHANNEL_W-1:0] channel_q;
  logic                           bank_q;
  logic        [BASE_INDEX_W-1:0] base_index_q;
  logic        [COEF_INDEX_W-1:0] coef_index_q;
  logic        [            31:0] data_q;
  logic                           base_busy;
  logic                           track_busy;
  logic                           wide_busy;
  logic                           ext_busy;
  int unsigned                    word;

  assign word = int'(cfg_word);

  // Sort the words by RAM, dropping those the loop processor does not use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_wr_q  <= 1'b0;
      track_wr_q <= 1'b0;
      wide_wr_q  <= 1'b0;
      ext_wr_q   <= 1'b0;
      mode_wr_q  <= 1'b0;
      kappa_wr_q <= 1'b0;
    end else begin
      base_wr_q  <= cfg_valid && (word inside {WORD_MODE, WORD_NOMINAL, WORD_AID, WORD_MON0,
                                               WORD_MON1, WORD_MON3});
      track_wr_q <= cfg_valid && (word >= WORD_TRACK) && (word < WORD_TRACK + NUM_COEF);
      wide_wr_q <= cfg_valid && (word >= WORD_WIDE) && (word < WORD_WIDE + NUM_COEF);
      ext_wr_q <= cfg_valid && (word inside {WORD_KAPPA, WORD_MON2, WORD_REC0, WORD_REC1});
      mode_wr_q <= cfg_valid && (word == WORD_MODE);
      kappa_wr_q <= cfg_valid && (word == WORD_KAPPA);
    end
  end

  always_ff @(posedge clk) begin
    channel_q <= cfg_channel;
    bank_q    <= cfg_bank;
    data_q    <= cfg_data;
    case (word)
      WORD_NOMINAL: base_index_q <= BASE_NOMINAL;
      WORD_AID:     base_index_q <= BASE_AID;
      WORD_MON0:    base_index_q <= BASE_MON0;
      WORD_MON1:    base_index_q <= BASE_MON1;
      WORD_MON3:    base_index_q <= BASE_MON3;
      default:      base_index_q <= BASE_MODE;
    endcase
    if (word >= WORD_WIDE) begin
      coef_index_q <= COEF_INDEX_W'(word - WORD_WIDE);
    end else begin
      coef_index_q <= COEF_INDEX_W'(word - WORD_TRACK);
    end
    case (word)
      WORD_MON2: ext_index_q <= EXT_MON2;
      WORD_REC0: ext_index_q <= EXT_REC0;
      WORD_REC1: ext_index_q <= EXT_REC1;
      default:   ext_index_q <= EXT_KAPPA;
    endcase
  end

  // Keep the mode and the pull-in kappa of every bank in registers, for the issue stage
  always_ff @(posedge clk) begin
    if (mode_wr_q) begin
      boc_q[BANK_W'({channel_q, bank_q})] <= data_q[MODE_BOC_BIT];
    end
    if (kappa_wr_q) begin
      pull_q[BANK_W'({channel_q, bank_q})] <= data_q[7:0];
    end
  end

  assign front_boc  = boc_q[BANK_W'({rd_channel, rd_bank})];
  assign front_pull = pull_q[BANK_W'({rd_channel, rd_bank})];

  spt_lp_cfg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (32),
      .WORDS       (BASE_WORDS)
  ) u_base (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (base_wr_q),
      .wr_channel(channel_q),
      .wr_bank   (bank_q),
      .wr_index  (base_index_q),
      .wr_data   (data_q),
      .rd_start  (rd_start),
      .rd_channel(rd_channel),
      .rd_bank   (rd_bank),
      .rd_busy   (base_busy),
      .out_valid (base_valid),
      .out_index (base_index),
      .out_data  (base_data)
  );

  spt_lp_cfg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (COEF_W),
      .WORDS       (NUM_COEF)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (track_wr_q),
      .wr_channel(channel_q),
      .wr_bank   (bank_q),
      .wr_index  (coef_index_q),
      .wr_data   (data_q[COEF_W-1:0]),
      .rd_start  (rd_start),
      .rd_channel(rd_channel),
      .rd_bank   (rd_bank),
      .rd_busy   (track_busy),
      .out_valid (track_valid),
      .out_index (track_index),
      .out_data  (track_data)
  );

  spt_lp_cfg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (COEF_W),
      .WORDS       (NUM_COEF)
  ) u_wide (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wide_wr_q),
      .wr_channel(channel_q),
      .wr_bank   (bank_q),
      .wr_index  (coef_index_q),
      .wr_data   (data_q[COEF_W-1:0]),
      .rd_start  (rd_start),
      .rd_channel(rd_channel),
      .rd_bank   (rd_bank),
      .rd_busy   (wide_busy),
      .out_valid (wide_valid),
      .out_index (wide_index),
      .out_data  (wide_data)
  );

  spt_lp_cfg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (32),
      .WORDS       (EXT_WORDS)
  ) u_ext (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (ext_wr_q),
      .wr_channel(channel_q),
      .wr_bank   (bank_q),
      .wr_index  (ext_index_q),
      .wr_data   (data_q),
      .rd_start  (rd_start),
      .rd_channel(rd_channel),
      .rd_bank   (rd_bank),
      .rd_busy   (ext_busy),
      .out_valid (ext_valid),
      .out_index (ext_index),
      .out_data  (ext_data)
  );

  assign rd_busy = base_busy || track_busy || wide_busy || ext_busy;

endmodule
