// Register block definitions

package spt_reg_pkg;
  import spt_pkg::*;

  // Address map
  localparam int unsigned AXI_ADDR_W = 20;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned NUM_CHANNELS_MAX = 64;
  localparam int unsigned MAX_ENGINES = NUM_CHANNELS_MAX / CHANNELS_PER_ENGINE;
  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;
  localparam int unsigned CHAN_WORDS = 32;
  localparam int unsigned CHAN_WORD_W = 5;
  localparam int unsigned CODE_WINDOW_WORDS = CODE_WORDS + SEC_WORDS;
  localparam int unsigned GLB_INDEX_W = 10;

  // Monitor window, four mapped RAM words a channel
  localparam int unsigned MON_STRIDE_W = $clog2(MON_WINDOW_SIZE);
  localparam int unsigned MON_SPAN_W = CHANNEL_W + MON_STRIDE_W;
  localparam int unsigned MON_INDEX_W = MON_STRIDE_W - 2;
  localparam int unsigned MON_WORDS = 4;
  localparam int unsigned MON_WORD_W = 2;
  localparam int unsigned MON_CFG_WORDS = CFG_WORDS_ALL - CFG_WORDS;
  localparam logic [AXI_ADDR_W-MON_SPAN_W-1:0] MON_BASE_INDEX =
      (AXI_ADDR_W - MON_SPAN_W)'(MON_WINDOW_BASE >> MON_SPAN_W);

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_SLVERR = 2'b10
  } axi_resp_e;

  // Global registers, byte offsets
  localparam int unsigned GLB_VERSION = 'h000;
  localparam int unsigned GLB_BUILD = 'h004;
  localparam int unsigned GLB_CONTROL = 'h008;
  localparam int unsigned GLB_SAMPLE_COUNT_LO = 'h010;
  localparam int unsigned GLB_SAMPLE_COUNT_HI = 'h014;
  localparam int unsigned GLB_FILL_BLOCK = 'h018;
  localparam int unsigned GLB_MEAS_PERIOD = 'h020;
  localparam int unsigned GLB_MEAS_FIRST_LO = 'h024;
  localparam int unsigned GLB_MEAS_FIRST_HI = 'h028;
  localparam int unsigned GLB_MEAS_CONTROL = 'h02C;
  localparam int unsigned GLB_IRQ_STATUS = 'h030;
  localparam int unsigned GLB_IRQ_ENABLE = 'h034;
  localparam int unsigned GLB_CHAN_EVENT_LO = 'h038;
  localparam int unsigned GLB_CHAN_EVENT_HI = 'h03C;
  localparam int unsigned GLB_RECORD_DROPS = 'h040;
  localparam int unsigned GLB_REFUSAL = 'h044;

  // Release 1.1
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd1;
  localparam logic [7:0] VERSION_PATCH = 8'd0;
  localparam logic [31:0] DESIGN_VERSION = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam int unsigned MIN_MEAS_PERIOD = BLOCK_SAMPLES;

  // Register fields
  localparam int unsigned CONTROL_INTAKE_EN = 0;
  localparam int unsigned CONTROL_PARITY_INJECT = 1;
  localparam int unsigned IRQ_CHANNEL = 0;
  localparam int unsigned IRQ_PARITY = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_RECORD_LOSS = 3;
  localparam int unsigned IRQ_REFUSED = 4;
  localparam int unsigned IRQ_W = 5;

  // Channel words by index
  localparam logic [CHAN_WORD_W-1:0] WORD_MODE = CHAN_WORD_W'(CH_MODE >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_CODE = CHAN_WORD_W'(CH_CODE >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_INTEG = CHAN_WORD_W'(CH_INTEG >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_SPACING = CHAN_WORD_W'(CH_SPACING >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_KAPPA = CHAN_WORD_W'(CH_KAPPA >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_MON0 = CHAN_WORD_W'(CH_MON0 >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_MON1 = CHAN_WORD_W'(CH_MON1 >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_LAST_CFG = CHAN_WORD_W'(CFG_WORDS - 1);
  localparam logic [CHAN_WORD_W-1:0] WORD_LOCK_STATUS = CHAN_WORD_W'(CH_LOCK_STATUS >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_START = CHAN_WORD_W'(CH_HO_START >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_CHIP = CHAN_WORD_W'(CH_HO_CHIP >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_FRAC = CHAN_WORD_W'(CH_HO_FRAC >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_CODE_RATE = CHAN_WORD_W'(CH_HO_CODE_RATE >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_PHASE = CHAN_WORD_W'(CH_HO_PHASE >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_CARR_RATE = CHAN_WORD_W'(CH_HO_CARR_RATE >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_HO_COUNTS = CHAN_WORD_W'(CH_HO_COUNTS >> 2);
  localparam logic [CHAN_WORD_W-1:0] WORD_COMMAND = CHAN_WORD_W'(CH_COMMAND >> 2);

  // Monitor words in the loop processor's numbering of the configuration
  localparam logic [CHAN_WORD_W-1:0] WORD_FIRST_MON = CHAN_WORD_W'(CFG_WORDS);
  localparam logic [CHAN_WORD_W-1:0] WORD_REC0 = CHAN_WORD_W'(CFG_WORDS + (MON_REC0 >> 2));
  localparam logic [CHAN_WORD_W-1:0] WORD_LAST_COPY = CHAN_WORD_W'(CFG_WORDS_ALL - 1);

  // Commands written to COMMAND[1:0]
  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_COMMIT = 2'd1,
    OP_START  = 2'd2,
    OP_STOP   = 2'd3
  } cmd_op_e;

  // Channel state changes made by the command sequencer
  typedef enum logic [1:0] {
    UPD_COMMIT = 2'd0,
    UPD_START  = 2'd1,
    UPD_STOP   = 2'd2,
    UPD_REFUSE = 2'd3
  } chan_upd_e;

  // Committed fields a running channel must keep, and the handover limits
  typedef struct packed {
    logic                   boc;
    logic [3:0]             boc_m;
    logic [CODE_CHIP_W-1:0] code_len;
    logic [CODE_CHIP_W-1:0] epoch_len;
    logic [SEC_LEN_W-1:0]   sec_len;
    logic [7:0]             epochs_per_code;
    logic [7:0]             integ_epochs;
  } chan_fixed_t;

  // LOCK_STATUS fields
  typedef struct packed {
    logic [15:0] cn0;
    logic        recovery;
    logic        side_peak;
    logic        carrier_lock;
    logic        code_lock;
  } chan_lock_t;

endpackage
