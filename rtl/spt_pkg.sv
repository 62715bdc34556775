// Sampit-BB shared definitions

package spt_pkg;

  // Block geometry
  localparam int unsigned CHANNELS_PER_ENGINE = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned CHANNEL_W = 6;
  localparam int unsigned BLOCK_SAMPLES = 512;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned BLOCK_TAG_W = 32;
  localparam int unsigned SAMPLE_TAG_W = BLOCK_TAG_W + OFFSET_W;
  localparam int unsigned SAMPLE_COUNT_W = 64;

  // Sample buffer, four samples to a word, two halves
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned BUF_WORD_W = 32;
  localparam int unsigned BUF_DEPTH = 256;
  localparam int unsigned BUF_ADDR_W = 8;

  // Code RAM, 512 words a channel
  localparam int unsigned CODE_CHIP_W = 14;
  localparam int unsigned MAX_CODE_LEN = 10230;
  localparam int unsigned CODE_WORDS = 320;
  localparam int unsigned SEC_BASE_WORD = 320;
  localparam int unsigned SEC_WORDS = 64;
  localparam int unsigned MAX_SEC_LEN = 2048;
  localparam int unsigned SEC_INDEX_W = 11;
  localparam int unsigned SEC_LEN_W = 12;
  localparam int unsigned CODE_WORD_ADDR_W = 9;
  localparam int unsigned CODE_ADDR_W = SLOT_W + CODE_WORD_ADDR_W;

  // Input power average, block sums with eight fraction bits
  localparam int unsigned POWER_W = 26;

  // Tags
  localparam int unsigned SESSION_W = 8;
  localparam int unsigned GEN_W = 4;

  // Correlators
  localparam int unsigned ACC_W = 28;
  localparam int unsigned NUM_CORR = 7;
  localparam int unsigned NSAMP_W = 24;
  localparam int unsigned CORR_COUNT_W = 32;

  typedef enum logic [2:0] {
    CORR_E1 = 3'd0,
    CORR_E2 = 3'd1,
    CORR_L1 = 3'd2,
    CORR_L2 = 3'd3,
    CORR_P  = 3'd4,
    CORR_VE = 3'd5,
    CORR_VL = 3'd6
  } corr_index_e;

  // Carrier table, 16 phases, mid-rise levels
  localparam int unsigned CARRIER_INDEX_W = 4;
  localparam logic signed [3:0] CARRIER_COS [16] = '{
    4'sd7, 4'sd5, 4'sd3, 4'sd1, -4'sd1, -4'sd3, -4'sd5, -4'sd7,
    -4'sd7, -4'sd5, -4'sd3, -4'sd1, 4'sd1, 4'sd3, 4'sd5, 4'sd7
  };
  localparam logic signed [3:0] CARRIER_SIN [16] = '{
    4'sd1, 4'sd3, 4'sd5, 4'sd7, 4'sd7, 4'sd5, 4'sd3, 4'sd1,
    -4'sd1, -4'sd3, -4'sd5, -4'sd7, -4'sd7, -4'sd5, -4'sd3, -4'sd1
  };

  // Very-early and very-late offsets, floor(2^32 / M)
  localparam int unsigned VE_OFFSET_W = 32;
  function automatic logic [31:0] ve_offset(input logic boc, input logic [3:0] m);
    if (!boc) return 32'h8000_0000;
    case (m)
      4'd2:    return 32'h8000_0000;
      4'd4:    return 32'h4000_0000;
      4'd6:    return 32'h2AAA_AAAA;
      4'd8:    return 32'h2000_0000;
      4'd10:   return 32'h1999_9999;
      4'd12:   return 32'h1555_5555;
      default: return 32'h8000_0000;
    endcase
  endfunction

  // Engine-side channel configuration
  typedef struct packed {
    logic                   boc;
    logic [3:0]             boc_m;
    logic [CODE_CHIP_W-1:0] code_len;
    logic [CODE_CHIP_W-1:0] epoch_len;
    logic [7:0]             integ_epochs;
    logic [SEC_LEN_W-1:0]   sec_len;
    logic [31:0]            half_spacing;
  } eng_cfg_t;

  // NCO and epoch state of one channel
  typedef struct packed {
    logic [31:0]            carrier_phase;
    logic signed [31:0]     carrier_cycles;
    logic signed [31:0]     carrier_rate;
    logic [CODE_CHIP_W-1:0] code_chip;
    logic [31:0]            code_frac;
    logic [31:0]            code_rate;
    logic [CODE_CHIP_W-1:0] epoch_chip;
    logic [7:0]             epoch_count;
    logic [SEC_INDEX_W-1:0] sec_index;
  } nco_state_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } cacc_t;

  typedef cacc_t [NUM_CORR-1:0] acc_set_t;

  // Channel context held in the engine's state RAM
  typedef struct packed {
    nco_state_t              nco;
    acc_set_t                acc;
    logic [NUM_CORR-1:0]     sat;
    logic [NSAMP_W-1:0]      nsamp;
    logic [CORR_COUNT_W-1:0] corr_count;
    logic                    boundary;
    eng_cfg_t                cfg;
    logic [GEN_W-1:0]        gen;
    logic [SESSION_W-1:0]    session;
  } chan_ctx_t;

  // Serial-number compare of block tags, true when a is before b
  function automatic logic block_before(input logic [BLOCK_TAG_W-1:0] a,
                                        input logic [BLOCK_TAG_W-1:0] b);
    logic [BLOCK_TAG_W-1:0] diff;
    diff = a - b;
    return diff[BLOCK_TAG_W-1];
  endfunction

  // Engine code RAM read latency seen by the replica unit
  localparam int unsigned CODE_RD_LATENCY = 2;

  // Engine to loop processor records
  typedef enum logic {
    REC_DUMP   = 1'b0,
    REC_MARKER = 1'b1
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e                 kind;
    logic [CHANNEL_W-1:0]      channel;
    logic [SESSION_W-1:0]      session;
    logic [GEN_W-1:0]          gen;
    logic [SAMPLE_TAG_W-1:0]   sample;
    logic [31:0]               code_rate;
    logic signed [31:0]        carrier_rate;
    // dump fields
    acc_set_t                  acc;
    logic [NUM_CORR-1:0]       sat;
    logic [NSAMP_W-1:0]        nsamp;
    logic [POWER_W-1:0]        power_ref;
    // marker fields
    logic [CODE_CHIP_W-1:0]    code_chip;
    logic [31:0]               code_frac;
    logic [31:0]               carrier_phase;
    logic signed [31:0]        carrier_cycles;
    logic [SEC_INDEX_W-1:0]    sec_index;
    logic [CORR_COUNT_W-1:0]   corr_count;
  } dump_rec_t;

  // Loop processor to engine NCO update
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [SESSION_W-1:0]   session;
    logic [BLOCK_TAG_W-1:0] apply_block;
    logic [31:0]            code_rate;
    logic signed [31:0]     carrier_rate;
    logic signed [33:0]     code_step;
  } nco_upd_t;

  // Host commands to an engine
  typedef enum logic [1:0] {
    CMD_CONFIG = 2'd0,
    CMD_START  = 2'd1,
    CMD_STOP   = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e              kind;
    logic [SLOT_W-1:0]      slot;
    logic [SESSION_W-1:0]   session;
    logic [GEN_W-1:0]       gen;
    eng_cfg_t               cfg;
    nco_state_t             init;
    logic [BLOCK_TAG_W-1:0] start_block;
  } host_cmd_t;

  // Channel stop causes
  typedef enum logic [3:0] {
    CAUSE_NONE            = 4'd0,
    CAUSE_HOST_STOP       = 4'd1,
    CAUSE_PARITY          = 4'd2,
    CAUSE_OVERRUN         = 4'd3,
    CAUSE_RECOVERY_FAILED = 4'd4,
    CAUSE_START_LATE      = 4'd5,
    CAUSE_CONFIG          = 4'd6,
    CAUSE_BUSY            = 4'd7
  } cause_e;

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    cause_e               cause;
    logic [SESSION_W-1:0] session;
  } eng_event_t;

  // Loop processor status to registers
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [SESSION_W-1:0] session;
    logic [GEN_W-1:0]     gen;
    logic                 code_lock;
    logic                 carrier_lock;
    logic                 side_peak;
    logic                 recovery;
    logic                 failed;
    logic [15:0]          cn0;
  } lp_status_t;

  // Measurement record, six 64-bit beats
  localparam int unsigned REC_BEATS = 6;
  localparam logic [3:0] REC_TYPE_MEAS = 4'h1;

  typedef struct packed {
    logic [CHANNEL_W-1:0]    channel;
    logic [SESSION_W-1:0]    session;
    logic [GEN_W-1:0]        gen;
    logic [SAMPLE_TAG_W-1:0] sample;
    logic [CODE_CHIP_W-1:0]  code_chip;
    logic [31:0]             code_frac;
    logic [SEC_INDEX_W-1:0]  sec_index;
    logic [31:0]             carrier_phase;
    logic signed [31:0]      carrier_cycles;
    logic signed [31:0]      carrier_rate;
    logic [31:0]             code_rate;
    logic [CORR_COUNT_W-1:0] corr_count;
    logic [15:0]             cn0;
    logic [15:0]             flags;
    logic [31:0]             lock_time;
  } meas_rec_t;

  // Record status flags
  localparam int unsigned FLAG_CODE_LOCK    = 0;
  localparam int unsigned FLAG_CARRIER_LOCK = 1;
  localparam int unsigned FLAG_SIDE_PEAK    = 2;
  localparam int unsigned FLAG_CYCLE_SLIP   = 3;
  localparam int unsigned FLAG_SATURATION   = 4;
  localparam int unsigned FLAG_RECOVERY     = 5;
  localparam int unsigned FLAG_PILOT        = 6;
  localparam int unsigned FLAG_RECORD_LOSS  = 7;

  // Per-channel register words, byte offsets inside a channel's window
  localparam int unsigned CH_MODE          = 'h00;
  localparam int unsigned CH_CODE          = 'h04;
  localparam int unsigned CH_INTEG         = 'h08;
  localparam int unsigned CH_SPACING       = 'h0C;
  localparam int unsigned CH_CODE_NOMINAL  = 'h10;
  localparam int unsigned CH_AID           = 'h14;
  localparam int unsigned CH_KAPPA         = 'h18;
  localparam int unsigned CH_MON0          = 'h1C;
  localparam int unsigned CH_MON1          = 'h20;
  localparam int unsigned CH_COEF_TRACK    = 'h24;
  localparam int unsigned CH_COEF_WIDE     = 'h40;
  localparam int unsigned CH_LOCK_STATUS   = 'h5C;
  localparam int unsigned CH_HO_START      = 'h60;
  localparam int unsigned CH_HO_CHIP       = 'h64;
  localparam int unsigned CH_HO_FRAC       = 'h68;
  localparam int unsigned CH_HO_CODE_RATE  = 'h6C;
  localparam int unsigned CH_HO_PHASE      = 'h70;
  localparam int unsigned CH_HO_CARR_RATE  = 'h74;
  localparam int unsigned CH_HO_COUNTS     = 'h78;
  localparam int unsigned CH_COMMAND       = 'h7C;
  localparam int unsigned CFG_WORDS        = 23;

  // Channel monitor window, configuration words 23 to 26 of the loop processor
  localparam int unsigned MON_WINDOW_BASE  = 'h08000;
  localparam int unsigned MON_WINDOW_SIZE  = 'h20;
  localparam int unsigned MON_MON2         = 'h00;
  localparam int unsigned MON_REC0         = 'h04;
  localparam int unsigned MON_REC1         = 'h08;
  localparam int unsigned MON_MON3         = 'h0C;
  localparam int unsigned CFG_WORDS_ALL    = 27;
  localparam int unsigned CFG_WORD_W       = 5;

  // Loop coefficient order inside a set
  localparam int unsigned NUM_COEF = 7;
  typedef enum logic [2:0] {
    COEF_DLL_K1 = 3'd0,
    COEF_DLL_K2 = 3'd1,
    COEF_PLL_K1 = 3'd2,
    COEF_PLL_K2 = 3'd3,
    COEF_PLL_K3 = 3'd4,
    COEF_FLL_K1 = 3'd5,
    COEF_FLL_K2 = 3'd6
  } coef_index_e;

  typedef struct packed {
    logic [4:0]  shift;
    logic [15:0] mant;
  } coef_t;

  // CORDIC
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned CORDIC_W = 32;
  localparam int unsigned MAG_W = 30;
  localparam int unsigned ANGLE_W = 16;
  localparam logic [15:0] CORDIC_ATAN [16] = '{
    16'd8192, 16'd4836, 16'd2555, 16'd1297, 16'd651, 16'd326, 16'd163, 16'd81,
    16'd41, 16'd20, 16'd10, 16'd5, 16'd3, 16'd1, 16'd1, 16'd0
  };

  // Noise gain of one accumulator, mean of cos^2 + sin^2 times the CORDIC gain squared
  localparam int unsigned NOISE_GAIN = 114;
  localparam int unsigned NOISE_SHIFT = 17;

  // Noise-bandwidth factor MON3.NBW, Q4.12
  localparam int unsigned NBW_W = 16;
  localparam int unsigned NBW_FRAC_W = 12;

endpackage
