// Acquisition engine shared definitions

package spt_acq_pkg;

  // Build limits
  localparam int unsigned LOG_N_MIN = 10;
  localparam int unsigned LOG_N_MAX_LIMIT = 15;
  localparam int unsigned LOG_L_MAX_LIMIT = 16;
  localparam int unsigned LOG_N_W = 5;
  localparam int unsigned CELL_INDEX_W = 16;
  localparam int unsigned SAMPLE_COUNT_W = 64;

  // Input samples and snapshot words, four samples a word
  localparam int unsigned IN_CODE_W = 4;
  localparam int unsigned SNAP_SAMPLE_W = 8;
  localparam int unsigned SNAP_WORD_W = 32;
  localparam int unsigned SNAP_LANES = 4;
  localparam int unsigned RESAMPLE_SUM_W = 10;
  localparam int unsigned RATE_MIN = 32'h0800_0000;
  localparam int unsigned REQ_SHIFT_W = 3;
  localparam int unsigned PWR_LOG_MIN = 4;
  localparam int unsigned PWR_LOG_MAX = 16;

  // Code banks, 32 chips and one parity bit a word
  localparam int unsigned CODE_BANKS = 2;
  localparam int unsigned MAX_CODE_LEN = 10230;
  localparam int unsigned CODE_LEN_W = 14;
  localparam int unsigned CODE_WORDS = 320;
  localparam int unsigned CODE_WORD_ADDR_W = 9;
  localparam int unsigned CODE_WORD_W = 32;
  localparam int unsigned M_MAX = 12;
  localparam int unsigned M_W = 4;
  localparam int signed REPLICA_LEVEL = 1024;

  // Datapath widths
  localparam int unsigned WIPE_W = 12;
  localparam int unsigned NCO_TABLE_W = 8;
  localparam int unsigned NCO_INDEX_W = 6;
  localparam int unsigned FFT_W = 16;
  localparam int unsigned TWIDDLE_W = 15;
  localparam int unsigned TWIDDLE_FRAC = 13;
  localparam int unsigned TWIDDLE_TABLE_W = 17;
  localparam int unsigned TWIDDLE_TABLE_FRAC = 15;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned CELL_W = 32;
  localparam int unsigned CELL_SUM_W = 48;
  localparam int unsigned SAT_COUNT_W = 16;
  localparam int unsigned SAT_TOTAL_W = 32;
  localparam int unsigned MUL_SHIFT_W = 5;
  localparam int unsigned PWR_SHIFT_W = 4;

  // Job fields
  localparam int unsigned K_W = 8;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned THR_W = 16;
  localparam int unsigned EXCL_W = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned DRIFT_FRAC = 16;
  localparam int unsigned OFFSET_ACC_W = 48;
  localparam int unsigned CYCLE_COUNT_W = 32;
  localparam int unsigned JOB_QUEUE_DEPTH = 2;

  // Record FIFO, in records of five beats
  localparam int unsigned RECORD_BEATS = 5;
  localparam int unsigned RECORD_SLOTS = 4;
  localparam int unsigned STREAM_W = 64;

  // Record types
  localparam logic [7:0] REC_TYPE_BIN = 8'h01;
  localparam logic [7:0] REC_TYPE_SUMMARY = 8'h02;

  // Summary causes
  typedef enum logic [7:0] {
    CAUSE_DONE      = 8'd0,
    CAUSE_ABORTED   = 8'd1,
    CAUSE_PARITY    = 8'd2,
    CAUSE_CANCELLED = 8'd3
  } end_cause_e;

  // Refusal causes
  typedef enum logic [3:0] {
    REFUSE_NONE        = 4'd0,
    REFUSE_BUSY        = 4'd1,
    REFUSE_CONFIG      = 4'd2,
    REFUSE_NO_SNAPSHOT = 4'd3,
    REFUSE_CAP_JOBS    = 4'd4,
    REFUSE_CAP_ACTIVE  = 4'd5,
    REFUSE_CAP_CONFIG  = 4'd6
  } refuse_e;

  // Interrupt causes, bit positions
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_DETECT = 1;
  localparam int unsigned IRQ_CAPTURE_DONE = 2;
  localparam int unsigned IRQ_REFUSED = 3;
  localparam int unsigned IRQ_PARITY = 4;
  localparam int unsigned IRQ_W = 5;

  // Register map, byte offsets
  localparam int unsigned AXIL_ADDR_W = 18;
  localparam logic [17:0] REG_VERSION = 18'h00000;
  localparam logic [17:0] REG_CMD = 18'h00004;
  localparam logic [17:0] REG_STATUS = 18'h00008;
  localparam logic [17:0] REG_IRQ_STATUS = 18'h0000C;
  localparam logic [17:0] REG_IRQ_ENABLE = 18'h00010;
  localparam logic [17:0] REG_BIN_STATUS = 18'h00014;
  localparam logic [17:0] REG_CAP_CTRL = 18'h00020;
  localparam logic [17:0] REG_CAP_RATE = 18'h00024;
  localparam logic [17:0] REG_CAP_LEN = 18'h00028;
  localparam logic [17:0] REG_CAP_AT_LO = 18'h0002C;
  localparam logic [17:0] REG_CAP_AT_HI = 18'h00030;
  localparam logic [17:0] REG_CAP_START_LO = 18'h00034;
  localparam logic [17:0] REG_CAP_START_HI = 18'h00038;
  localparam logic [17:0] REG_CAP_SAT = 18'h0003C;
  localparam logic [17:0] REG_COUNT_LO = 18'h00040;
  localparam logic [17:0] REG_COUNT_HI = 18'h00044;
  localparam logic [17:0] REG_PWR_MEAN = 18'h00048;
  localparam logic [17:0] REG_PWR_COUNT = 18'h0004C;
  localparam logic [17:0] REG_SNAP_LEN = 18'h00050;
  localparam logic [17:0] REG_JOB_CODE = 18'h00080;
  localparam logic [17:0] REG_JOB_STEP = 18'h00084;
  localparam logic [17:0] REG_JOB_SIZE = 18'h00088;
  localparam logic [17:0] REG_JOB_F0 = 18'h0008C;
  localparam logic [17:0] REG_JOB_DF = 18'h00090;
  localparam logic [17:0] REG_JOB_DRIFT0 = 18'h00094;
  localparam logic [17:0] REG_JOB_DRIFT_STEP = 18'h00098;
  localparam logic [17:0] REG_JOB_SCALE_FWD = 18'h0009C;
  localparam logic [17:0] REG_JOB_SCALE_INV = 18'h000A0;
  localparam logic [17:0] REG_JOB_DETECT = 18'h000A4;
  localparam logic [17:0] REG_JOB_TAG = 18'h000A8;
  localparam logic [17:0] REG_TEST = 18'h000C0;
  localparam logic [17:0] CODE_WINDOW_BASE = 18'h01000;
  localparam logic [17:0] SNAP_WINDOW_BASE = 18'h20000;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Command bits
  localparam int unsigned CMD_CAPTURE = 0;
  localparam int unsigned CMD_START = 1;
  localparam int unsigned CMD_ABORT = 2;
  localparam int unsigned CMD_PWR_RESTART = 3;

  // One job as it leaves the queue
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic                    bank;
    logic [M_W-1:0]          m;
    logic [CODE_LEN_W-1:0]   code_len;
    logic [31:0]             code_step;
    logic [LOG_N_W-1:0]      log_n;
    logic                    padded;
    logic [K_W-1:0]          blocks;
    logic [BIN_W-1:0]        bin_count;
    logic [31:0]             f0;
    logic [31:0]             df;
    logic [31:0]             drift0;
    logic [31:0]             drift_step;
    logic [15:0]             scale_code;
    logic [15:0]             scale_data;
    logic [15:0]             scale_inv;
    logic [MUL_SHIFT_W-1:0]  mul_shift;
    logic [PWR_SHIFT_W-1:0]  pwr_shift;
    logic [THR_W-1:0]        thr;
    logic [EXCL_W-1:0]       excl;
  } job_t;

  // Frame kinds on the FFT streams
  typedef enum logic {
    FRAME_CODE = 1'b0,
    FRAME_DATA = 1'b1
  } frame_kind_e;

  // Side information that travels with every frame
  typedef struct packed {
    frame_kind_e         kind;
    logic [BIN_W-1:0]    bin;
    logic [K_W-1:0]      block;
    logic                first_block;
    logic                last_block;
    logic                last_bin;
    logic [15:0]         scale;
    logic [CELL_INDEX_W-1:0] offset;
    logic [SAT_COUNT_W-1:0]  sat_fwd;
    logic [SAT_COUNT_W-1:0]  sat_mul;
  } frame_meta_t;

  // One bin's result from the peak search
  typedef struct packed {
    logic [BIN_W-1:0]        bin;
    logic [CELL_W-1:0]       max_value;
    logic [CELL_INDEX_W-1:0] max_index;
    logic [CELL_W-1:0]       left;
    logic [CELL_W-1:0]       right;
    logic [CELL_W-1:0]       second_value;
    logic [CELL_INDEX_W-1:0] second_index;
    logic [CELL_W-1:0]       mean;
    logic                    detected;
    logic                    cell_saturated;
    logic [SAT_COUNT_W-1:0]  sat_fwd;
    logic [SAT_COUNT_W-1:0]  sat_mul;
    logic [SAT_COUNT_W-1:0]  sat_inv;
  } bin_result_t;

endpackage
