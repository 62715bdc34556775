// Loop processor definitions

package spt_lp_pkg;
  import spt_pkg::*;

  // LP-side configuration words, in the order of the base RAM
  localparam int unsigned BASE_WORDS = 6;
  localparam int unsigned BASE_INDEX_W = $clog2(BASE_WORDS);
  localparam logic [BASE_INDEX_W-1:0] BASE_MODE = 3'd0;
  localparam logic [BASE_INDEX_W-1:0] BASE_NOMINAL = 3'd1;
  localparam logic [BASE_INDEX_W-1:0] BASE_AID = 3'd2;
  localparam logic [BASE_INDEX_W-1:0] BASE_MON0 = 3'd3;
  localparam logic [BASE_INDEX_W-1:0] BASE_MON1 = 3'd4;
  localparam logic [BASE_INDEX_W-1:0] BASE_MON3 = 3'd5;
  localparam int unsigned COEF_INDEX_W = $clog2(NUM_COEF);
  localparam int unsigned COEF_W = $bits(coef_t);
  localparam int unsigned MODE_BOC_BIT = 0;
  localparam int unsigned MODE_PILOT_BIT = 1;
  localparam int unsigned AID_SCALE_W = 24;

  // Sine-BOC words, in the order of their RAM
  localparam int unsigned EXT_WORDS = 4;
  localparam int unsigned EXT_INDEX_W = $clog2(EXT_WORDS);
  localparam logic [EXT_INDEX_W-1:0] EXT_KAPPA = 2'd0;
  localparam logic [EXT_INDEX_W-1:0] EXT_MON2 = 2'd1;
  localparam logic [EXT_INDEX_W-1:0] EXT_REC0 = 2'd2;
  localparam logic [EXT_INDEX_W-1:0] EXT_REC1 = 2'd3;

  // Sine-BOC settings of a record
  typedef struct packed {
    logic [7:0]  kappa_pull;
    logic [7:0]  kappa_track;
    logic [7:0]  kappa_step;
    logic [7:0]  window;
    logic [7:0]  settle;
    logic [7:0]  energy_thr;
    logic [7:0]  wd_thr;
    logic [7:0]  wd_limit;
    logic [15:0] rec_step;
    logic [7:0]  rec_count;
    logic [3:0]  rec_dwell;
    logic [3:0]  rec_max_fail;
    logic [7:0]  rec_wait;
    logic [7:0]  lock_hold;
    logic [7:0]  ramp_hold;
    logic [7:0]  cn0_floor;
  } boc_cfg_t;

  // Fields of the configuration words that a record uses
  typedef struct packed {
    logic                   boc;
    logic                   pilot;
    logic [31:0]            code_nominal;
    logic [AID_SCALE_W-1:0] aid_scale;
    logic [7:0]             sig_thr;
    logic [3:0]             avg_shift;
    logic [3:0]             slip_shift;
    logic [7:0]             lock_on;
    logic [7:0]             lock_off;
    logic [15:0]            pli_thr;
    logic [7:0]             slip_thr;
    logic [NBW_W-1:0]       nbw;
    logic signed [15:0]     cn0_offset;
    boc_cfg_t               boc_cfg;
  } lp_cfg_t;

  // CORDIC passes of a dump, VE and VL last so that a build without them stops early
  localparam int unsigned PASS_W = 4;
  localparam logic [PASS_W-1:0] PASS_P = 4'd0;
  localparam logic [PASS_W-1:0] PASS_E1 = 4'd1;
  localparam logic [PASS_W-1:0] PASS_E2 = 4'd2;
  localparam logic [PASS_W-1:0] PASS_CE = 4'd3;
  localparam logic [PASS_W-1:0] PASS_L1 = 4'd4;
  localparam logic [PASS_W-1:0] PASS_L2 = 4'd5;
  localparam logic [PASS_W-1:0] PASS_CL = 4'd6;
  localparam logic [PASS_W-1:0] PASS_AE = 4'd7;
  localparam logic [PASS_W-1:0] PASS_BE = 4'd8;
  localparam logic [PASS_W-1:0] PASS_AL = 4'd9;
  localparam logic [PASS_W-1:0] PASS_BL = 4'd10;
  localparam logic [PASS_W-1:0] PASS_VE = 4'd11;
  localparam logic [PASS_W-1:0] PASS_VL = 4'd12;

  // PCF sums, energies and the recovery arithmetic
  localparam int unsigned PCF_W = MAG_W + 2;
  localparam int unsigned ENERGY_W = 2 * MAG_W + 1;
  localparam int unsigned ENERGY_SUM_W = 72;
  localparam int unsigned STEP_W = 34;
  localparam int unsigned NOISE_GAIN_W = $clog2(NOISE_GAIN);
  localparam int unsigned NOISE_PRODUCT_W = NSAMP_W + NBW_W + POWER_W + NOISE_GAIN_W;
  localparam int unsigned NOISE_FLOOR_SHIFT = NOISE_SHIFT + NBW_FRAC_W;
  localparam int unsigned NOISE_FLOOR_W = NOISE_PRODUCT_W - NOISE_FLOOR_SHIFT;
  localparam logic signed [STEP_W-1:0] FIRST_OFFSET = -34'sd6442450944;

  // Dump fields for the monitor
  typedef struct packed {
    logic               sat;
    logic [NSAMP_W-1:0] nsamp;
    logic [POWER_W-1:0] power_ref;
  } held_dump_t;

  // Record fields kept from acceptance to retirement
  typedef struct packed {
    rec_kind_e                       kind;
    logic [CHANNEL_W-1:0]            channel;
    logic [SESSION_W-1:0]            session;
    logic [GEN_W-1:0]                gen;
    logic [SAMPLE_TAG_W-1:0] sample;
    logic [31:0]                     code_rate;
    logic signed [31:0]              carrier_rate;
    logic [CODE_CHIP_W-1:0]          code_chip;
    logic [31:0]                     code_frac;
    logic [31:0]                     carrier_phase;
    logic signed [31:0]              carrier_cycles;
    logic [SEC_INDEX_W-1:0]          sec_index;
    logic [CORR_COUNT_W-1:0]         corr_count;
  } lp_rec_t;

  // Monitor answer of a record
  typedef struct packed {
    logic                     code_lock;
    logic                     carrier_lock;
    logic [15:0]              cn0;
    logic                     sat;
    logic                     side_peak;
    logic                     slip;
    logic                     recovery;
    logic signed [STEP_W-1:0] step;
    logic                     failed;
    logic [7:0]               kappa;
  } mon_answer_t;

  // Cycles from the input of the loop filters, and of the lock-time unit, to their results
  localparam int unsigned FILTER_LATENCY = 18;
  localparam int unsigned LOCK_LATENCY = 5;
  localparam int unsigned LOCK_TIME_W = 32;

  // Take one base word into the settings of a record
  function automatic lp_cfg_t take_base(input lp_cfg_t cfg, input logic valid,
                                        input logic [BASE_INDEX_W-1:0] index,
                                        input logic [31:0] data);
    lp_cfg_t next;
    next = cfg;
    if (valid) begin
      case (index)
        BASE_MODE: begin
          next.boc   = data[MODE_BOC_BIT];
          next.pilot = data[MODE_PILOT_BIT];
        end
        BASE_NOMINAL: next.code_nominal = data;
        BASE_AID:     next.aid_scale = data[AID_SCALE_W-1:0];
        BASE_MON0: begin
          next.sig_thr   = data[7:0];
          next.avg_shift = data[11:8];
          next.slip_shift = data[15:12];
          next.lock_on   = data[23:16];
          next.lock_off  = data[31:24];
        end
        BASE_MON1: begin
          next.pli_thr        = data[15:0];
          next.boc_cfg.window = data[23:16];
          next.boc_cfg.settle = data[31:24];
        end
        default: begin
          next.nbw        = data[NBW_W-1:0];
          next.cn0_offset = data[31:16];
        end
      endcase
    end
    return next;
  endfunction

  // Take one sine-BOC word into the settings of a record
  function automatic lp_cfg_t take_ext(input lp_cfg_t cfg, input logic valid,
                                       input logic [EXT_INDEX_W-1:0] index,
                                       input logic [31:0] data);
    lp_cfg_t next;
    next = cfg;
    if (valid) begin
      case (index)
        EXT_KAPPA: begin
          next.boc_cfg.kappa_pull  = data[7:0];
          next.boc_cfg.kappa_track = data[15:8];
          next.boc_cfg.kappa_step  = data[23:16];
        end
        EXT_MON2: begin
          next.boc_cfg.energy_thr = data[7:0];
          next.boc_cfg.wd_thr     = data[15:8];
          next.boc_cfg.wd_limit   = data[23:16];
          next.slip_thr           = data[31:24];
        end
        EXT_REC0: begin
          next.boc_cfg.rec_step     = data[15:0];
          next.boc_cfg.rec_count    = data[23:16];
          next.boc_cfg.rec_dwell    = data[27:24];
          next.boc_cfg.rec_max_fail = data[31:28];
        end
        default: begin
          next.boc_cfg.rec_wait  = data[7:0];
          next.boc_cfg.lock_hold = data[15:8];
          next.boc_cfg.ramp_hold = data[23:16];
          next.boc_cfg.cn0_floor = data[31:24];
        end
      endcase
    end
    return next;
  endfunction

  // Lock hysteresis shared by code lock, carrier lock and the energy test
  localparam int unsigned LOCK_COUNT_W = 8;

  typedef struct packed {
    logic [LOCK_COUNT_W-1:0] present;
    logic [LOCK_COUNT_W-1:0] absent;
    logic                    lock;
  } lock_count_t;

  // Count a passing or failing dump, saturating, and set or clear the lock
  function automatic lock_count_t lock_step(input lock_count_t old, input logic pass,
                                            input logic [LOCK_COUNT_W-1:0] on,
                                            input logic [LOCK_COUNT_W-1:0] off);
    lock_count_t next;
    next = old;
    if (pass) begin
      next.present = (old.present == '1) ? old.present : old.present + 1'b1;
      next.absent  = '0;
      if (next.present >= on) next.lock = 1'b1;
    end else begin
      next.present = '0;
      next.absent  = (old.absent == '1) ? old.absent : old.absent + 1'b1;
      if (next.absent >= off) next.lock = 1'b0;
    end
    return next;
  endfunction

  // Costas wrap w(a): move the angle by half a cycle into [-1/4, 1/4)
  function automatic logic signed [ANGLE_W-1:0] costas_wrap(input logic signed [ANGLE_W-1:0] a);
    return (a[ANGLE_W-1] != a[ANGLE_W-2]) ? {~a[ANGLE_W-1], a[ANGLE_W-2:0]} : a;
  endfunction

endpackage
