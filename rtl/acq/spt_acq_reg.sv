// Acquisition host registers

module spt_acq_reg
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768,
    parameter int unsigned SNAP_SAMPLES = 131072
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    spt_acq_cap_if.reg_side cap,
    spt_acq_job_if.host     job,
    spt_acq_code_if.host    code,
    spt_acq_irq_if.sink     events,

    output logic irq
);

  localparam int unsigned NEED_LEN_W = K_W + 1 + LOG_N_MAX_LIMIT;
  localparam int unsigned SNAP_WORDS = SNAP_SAMPLES / SNAP_LANES;
  localparam int unsigned SNAP_INDEX_W = 15;
  localparam logic [3:0] FULL_STROBE = 4'hF;
  localparam logic [4:0] PWR_LOG_DEFAULT = 5'd16;

  // Reset values of the registers with more than zero
  localparam logic [2:0] CAP_SHIFT_RESET = 3'd0;
  localparam logic [4:0] CAP_PWR_LOG_RESET = 5'd10;
  localparam logic [31:0] CAP_RATE_RESET = 32'h1B4E_81B5;

  typedef enum logic [4:0] {
    R_VERSION,
    R_CMD,
    R_STATUS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_BIN_STATUS,
    R_CAP_CTRL,
    R_CAP_RATE,
    R_CAP_LEN,
    R_CAP_AT_LO,
    R_CAP_AT_HI,
    R_CAP_START_LO,
    R_CAP_START_HI,
    R_CAP_SAT,
    R_COUNT_LO,
    R_COUNT_HI,
    R_PWR_MEAN,
    R_PWR_COUNT,
    R_SNAP_LEN,
    R_JOB_CODE,
    R_JOB_STEP,
    R_JOB_SIZE,
    R_JOB_F0,
    R_JOB_DF,
    R_JOB_DRIFT0,
    R_JOB_DRIFT_STEP,
    R_JOB_SCALE_FWD,
    R_JOB_SCALE_INV,
    R_JOB_DETECT,
    R_JOB_TAG,
    R_TEST
  } reg_index_e;

  typedef enum logic [1:0] {
    AREA_NONE,
    AREA_REG,
    AREA_CODE,
    AREA_SNAP
  } area_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_COMMAND,
    ST_CODE_REQ,
    ST_CODE_READ,
    ST_SNAP_REQ,
    ST_SNAP_READ
  } state_e;

  // Front end request
  logic                              req_valid;
  logic                              req_write;
  logic       [     AXIL_ADDR_W-1:0] req_addr;
  logic       [                31:0] req_wdata;
  logic       [                 3:0] req_wstrb;
  logic                              req_done;
  logic                              req_error;
  logic       [                31:0] req_rdata;

  // Decoded access
  area_e                             area;
  reg_index_e                        reg_index;
  logic                              code_word_ok;
  logic                              snap_word_ok;
  area_e                             area_q;
  reg_index_e                        reg_index_q;
  state_e                            state_q;
  logic       [                31:0] write_mask;
  logic       [                31:0] reg_rdata;
  logic       [                31:0] merged;
  logic                              reg_write;
  logic                              reg_read;

  // Host registers
  logic       [           IRQ_W-1:0] irq_status_q;
  logic       [           IRQ_W-1:0] irq_enable_q;
  logic                              cap_timed_q;
  logic       [     REQ_SHIFT_W-1:0] cap_shift_q;
  logic       [                 4:0] cap_pwr_log_q;
  logic       [                31:0] cap_rate_q;
  logic       [                17:0] cap_len_q;
  logic       [                31:0] cap_at_lo_q;
  logic       [                31:0] cap_at_hi_q;
  logic                              test_parity_q;
  logic       [                31:0] count_high_q;
  logic                              count_held_q;

  // Commands and status
  job_t                              staged_job;
  logic                              job_write;
  logic                              job_ok;
  logic       [      NEED_LEN_W-1:0] job_need_len;
  logic                              cap_ok;
  logic                              cmd_launch;
  logic                              cmd_busy;
  logic                              cmd_abort;
  logic                              cmd_capture;
  logic                              cmd_push;
  logic                              cmd_pwr_restart;
  logic                              cmd_refuse;
  refuse_e                           refuse_cause;
  logic                              capture_launched_q;
  logic       [                17:0] capture_len_q;
  logic                              capture_busy;
  logic                              snap_valid;
  logic       [           IRQ_W-1:0] irq_set;
  logic       [           IRQ_W-1:0] irq_clear;
  logic       [           IRQ_W-1:0] irq_status_next;
  logic       [           IRQ_W-1:0] irq_enable_next;
  logic                              irq_q;

  // Windows
  logic                              code_req_q;
  logic                              code_we_q;
  logic                              code_bank_q;
  logic       [CODE_WORD_ADDR_W-1:0] code_addr_q;
  logic       [     CODE_WORD_W-1:0] code_wdata_q;
  logic                              snap_req_q;
  logic       [                15:0] snap_addr_q;

  logic                              unused_prot;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  spt_acq_reg_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .req_wstrb     (req_wstrb),
      .req_done      (req_done),
      .req_error     (req_error),
      .req_rdata     (req_rdata)
  );

  // Decode the address
  assign code_word_ok = (req_addr[CODE_WORD_ADDR_W+1:2] < CODE_WORD_ADDR_W'(CODE_WORDS));
  assign snap_word_ok = (32'(req_addr[SNAP_INDEX_W+1:2]) < SNAP_WORDS);

  always_comb begin
    area = AREA_REG;
    reg_index = R_VERSION;
    if (req_addr[1:0] != 2'b00) begin
      area = AREA_NONE;
    end else if ((req_addr & SNAP_WINDOW_BASE) != '0) begin
      area = snap_word_ok ? AREA_SNAP : AREA_NONE;
    end else if (req_addr[17:12] == CODE_WINDOW_BASE[17:12]) begin
      area = code_word_ok ? AREA_CODE : AREA_NONE;
    end else begin
      case (req_addr)
        REG_VERSION:        reg_index = R_VERSION;
        REG_CMD:            reg_index = R_CMD;
        REG_STATUS:         reg_index = R_STATUS;
        REG_IRQ_STATUS:     reg_index = R_IRQ_STATUS;
        REG_IRQ_ENABLE:     reg_index = R_IRQ_ENABLE;
        REG_BIN_STATUS:     reg_index = R_BIN_STATUS;
        REG_CAP_CTRL:       reg_index = R_CAP_CTRL;
        REG_CAP_RATE:       reg_index = R_CAP_RATE;
        REG_CAP_LEN:        reg_index = R_CAP_LEN;
        REG_CAP_AT_LO:      reg_index = R_CAP_AT_LO;
        REG_CAP_AT_HI:      reg_index = R_CAP_AT_HI;
        REG_CAP_START_LO:   reg_index = R_CAP_START_LO;
        REG_CAP_START_HI:   reg_index = R_CAP_START_HI;
        REG_CAP_SAT:        reg_index = R_CAP_SAT;
        REG_COUNT_LO:       reg_index = R_COUNT_LO;
        REG_COUNT_HI:       reg_index = R_COUNT_HI;
        REG_PWR_MEAN:       reg_index = R_PWR_MEAN;
        REG_PWR_COUNT:      reg_index = R_PWR_COUNT;
        REG_SNAP_LEN:       reg_index = R_SNAP_LEN;
        REG_JOB_CODE:       reg_index = R_JOB_CODE;
        REG_JOB_STEP:       reg_index = R_JOB_STEP;
        REG_JOB_SIZE:       reg_index = R_JOB_SIZE;
        REG_JOB_F0:         reg_index = R_JOB_F0;
        REG_JOB_DF:         reg_index = R_JOB_DF;
        REG_JOB_DRIFT0:     reg_index = R_JOB_DRIFT0;
        REG_JOB_DRIFT_STEP: reg_index = R_JOB_DRIFT_STEP;
        REG_JOB_SCALE_FWD:  reg_index = R_JOB_SCALE_FWD;
        REG_JOB_SCALE_INV:  reg_index = R_JOB_SCALE_INV;
        REG_JOB_DETECT:     reg_index = R_JOB_DETECT;
        REG_JOB_TAG:        reg_index = R_JOB_TAG;
        REG_TEST:           reg_index = R_TEST;
        default:            area = AREA_NONE;
      endcase
    end
  end

  // Step through one access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      area_q <= AREA_NONE;
      reg_index_q <= R_VERSION;
      code_req_q <= 1'b0;
      snap_req_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (req_valid) begin
            area_q <= area;
            reg_index_q <= reg_index;
            state_q <= ST_ACCESS;
          end
        end
        ST_ACCESS: begin
          if (cmd_launch) begin
            state_q <= ST_COMMAND;
          end else if (area_q == AREA_CODE && (!req_write || req_wstrb == FULL_STROBE)) begin
            code_req_q <= 1'b1;
            state_q <= ST_CODE_REQ;
          end else if (area_q == AREA_SNAP && !req_write) begin
            snap_req_q <= 1'b1;
            state_q <= ST_SNAP_REQ;
          end else begin
            state_q <= ST_IDLE;
          end
        end
        ST_COMMAND: begin
          if (!cmd_busy) begin
            state_q <= ST_IDLE;
          end
        end
        ST_CODE_REQ: begin
          if (code.host_ack) begin
            code_req_q <= 1'b0;
            if (code_we_q || code.host_rvalid) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_CODE_READ;
            end
          end
        end
        ST_CODE_READ: begin
          if (code.host_rvalid) begin
            state_q <= ST_IDLE;
          end
        end
        ST_SNAP_REQ: begin
          if (cap.host_ack) begin
            snap_req_q <= 1'b0;
            if (cap.host_valid) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_SNAP_READ;
            end
          end
        end
        ST_SNAP_READ: begin
          if (cap.host_valid) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Latch the window address and data at the request
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && req_valid) begin
      code_we_q <= req_write;
      code_bank_q <= req_addr[CODE_WORD_ADDR_W+2];
      code_addr_q <= req_addr[CODE_WORD_ADDR_W+1:2];
      code_wdata_q <= req_wdata;
      snap_addr_q <= 16'(req_addr[SNAP_INDEX_W+1:2]);
    end
  end

  // Answer the front end
  always_comb begin
    req_done  = 1'b0;
    req_error = 1'b0;
    req_rdata = '0;
    case (state_q)
      ST_ACCESS: begin
        case (area_q)
          AREA_REG: begin
            req_done  = !cmd_launch;
            req_rdata = reg_rdata;
          end
          AREA_CODE: begin
            req_done  = req_write && (req_wstrb != FULL_STROBE);
            req_error = 1'b1;
          end
          AREA_SNAP: begin
            req_done  = req_write;
            req_error = 1'b1;
          end
          default: begin
            req_done  = 1'b1;
            req_error = 1'b1;
          end
        endcase
      end
      ST_COMMAND: begin
        req_done = !cmd_busy;
      end
      ST_CODE_REQ: begin
        req_done  = code.host_ack && (code_we_q || code.host_rvalid);
        req_error = !code_we_q && code.host_rerror;
        req_rdata = code.host_rdata;
      end
      ST_CODE_READ: begin
        req_done  = code.host_rvalid;
        req_error = code.host_rerror;
        req_rdata = code.host_rdata;
      end
      ST_SNAP_REQ: begin
        req_done  = cap.host_ack && cap.host_valid;
        req_rdata = cap.host_data;
      end
      ST_SNAP_READ: begin
        req_done  = cap.host_valid;
        req_rdata = cap.host_data;
      end
      default: begin
        req_done = 1'b0;
      end
    endcase
  end

  // Code window
  assign code.host_req = code_req_q;
  assign code.host_we = code_we_q;
  assign code.host_bank = code_bank_q;
  assign code.host_addr = code_addr_q;
  assign code.host_wdata = code_wdata_q;
  assign code.parity_invert = test_parity_q;

  // Snapshot window
  assign cap.host_req = snap_req_q;
  assign cap.host_addr = snap_addr_q;

  // Read the registers
  assign capture_busy = cap.busy || capture_launched_q;
  assign snap_valid = cap.snap_valid && !capture_launched_q;

  always_comb begin
    reg_rdata = '0;
    case (reg_index_q)
      R_VERSION: reg_rdata = VERSION_VALUE;
      R_CMD: reg_rdata = '0;
      R_STATUS: begin
        reg_rdata[0] = capture_busy;
        reg_rdata[1] = snap_valid;
        reg_rdata[2] = job.running;
        reg_rdata[5:4] = job.queued;
        reg_rdata[11:8] = refuse_cause;
        reg_rdata[31:16] = job.running ? job.running_tag : '0;
      end
      R_IRQ_STATUS: reg_rdata[IRQ_W-1:0] = irq_status_q;
      R_IRQ_ENABLE: reg_rdata[IRQ_W-1:0] = irq_enable_q;
      R_BIN_STATUS: reg_rdata[BIN_W-1:0] = job.running ? job.running_bin : '0;
      R_CAP_CTRL: begin
        reg_rdata[0] = cap_timed_q;
        reg_rdata[6:4] = cap_shift_q;
        reg_rdata[12:8] = cap_pwr_log_q;
      end
      R_CAP_RATE: reg_rdata = cap_rate_q;
      R_CAP_LEN: reg_rdata[17:0] = cap_len_q;
      R_CAP_AT_LO: reg_rdata = cap_at_lo_q;
      R_CAP_AT_HI: reg_rdata = cap_at_hi_q;
      R_CAP_START_LO: reg_rdata = cap.start_sample[31:0];
      R_CAP_START_HI: reg_rdata = cap.start_sample[63:32];
      R_CAP_SAT: reg_rdata = cap.sat_count;
      R_COUNT_LO: reg_rdata = cap.sample_count[31:0];
      R_COUNT_HI: reg_rdata = count_held_q ? count_high_q : cap.sample_count[63:32];
      R_PWR_MEAN: reg_rdata = cap.pwr_mean;
      R_PWR_COUNT: reg_rdata = cap.pwr_count;
      R_SNAP_LEN: reg_rdata[17:0] = snap_valid ? cap.snap_len : '0;
      R_JOB_CODE: begin
        reg_rdata[0] = staged_job.bank;
        reg_rdata[7:4] = staged_job.m;
        reg_rdata[29:16] = staged_job.code_len;
      end
      R_JOB_STEP: reg_rdata = staged_job.code_step;
      R_JOB_SIZE: begin
        reg_rdata[3:0] = staged_job.log_n[3:0];
        reg_rdata[4] = staged_job.padded;
        reg_rdata[15:8] = staged_job.blocks;
        reg_rdata[25:16] = staged_job.bin_count;
      end
      R_JOB_F0: reg_rdata = staged_job.f0;
      R_JOB_DF: reg_rdata = staged_job.df;
      R_JOB_DRIFT0: reg_rdata = staged_job.drift0;
      R_JOB_DRIFT_STEP: reg_rdata = staged_job.drift_step;
      R_JOB_SCALE_FWD: reg_rdata = {staged_job.scale_data, staged_job.scale_code};
      R_JOB_SCALE_INV: begin
        reg_rdata[15:0]  = staged_job.scale_inv;
        reg_rdata[20:16] = staged_job.mul_shift;
        reg_rdata[27:24] = staged_job.pwr_shift;
      end
      R_JOB_DETECT: begin
        reg_rdata[15:0]  = staged_job.thr;
        reg_rdata[23:16] = staged_job.excl;
      end
      R_JOB_TAG: reg_rdata[TAG_W-1:0] = staged_job.tag;
      R_TEST: reg_rdata[0] = test_parity_q;
      default: reg_rdata = '0;
    endcase
  end

  // Merge the write under its byte strobes
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[8*b+:8] = {8{req_wstrb[b]}};
    end
  end

  assign merged = (reg_rdata & ~write_mask) | (req_wdata & write_mask);
  assign reg_write = (state_q == ST_ACCESS) && (area_q == AREA_REG) && req_write;
  assign reg_read = (state_q == ST_ACCESS) && (area_q == AREA_REG) && !req_write;

  // Write the capture and test registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_timed_q <= 1'b0;
      cap_shift_q <= CAP_SHIFT_RESET;
      cap_pwr_log_q <= CAP_PWR_LOG_RESET;
      cap_rate_q <= CAP_RATE_RESET;
      cap_len_q <= '0;
      cap_at_lo_q <= '0;
      cap_at_hi_q <= '0;
      test_parity_q <= 1'b0;
    end else if (reg_write) begin
      case (reg_index_q)
        R_CAP_CTRL: begin
          cap_timed_q   <= merged[0];
          cap_shift_q   <= merged[6:4];
          cap_pwr_log_q <= merged[12:8];
        end
        R_CAP_RATE: cap_rate_q <= merged;
        R_CAP_LEN: cap_len_q <= merged[17:0];
        R_CAP_AT_LO: cap_at_lo_q <= merged;
        R_CAP_AT_HI: cap_at_hi_q <= merged;
        R_TEST: test_parity_q <= merged[0];
        default: begin
        end
      endcase
    end
  end

  // Hold the upper count half from a read of the lower one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_high_q <= '0;
      count_held_q <= 1'b0;
    end else if (reg_read && reg_index_q == R_COUNT_LO) begin
      count_high_q <= cap.sample_count[63:32];
      count_held_q <= 1'b1;
    end else if (reg_read && reg_index_q == R_COUNT_HI) begin
      count_held_q <= 1'b0;
    end
  end

  // Stage the job as START will queue it
  assign job_write = reg_write && (reg_index_q >= R_JOB_CODE) && (reg_index_q <= R_JOB_TAG);

  spt_acq_reg_job u_job (
      .clk  (clk),
      .rst_n(rst_n),
      .write(job_write),
      .word (req_addr[5:2]),
      .data (merged),
      .job  (staged_job)
  );

  spt_acq_reg_check #(
      .N_MAX       (N_MAX),
      .SNAP_SAMPLES(SNAP_SAMPLES)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .m           (staged_job.m),
      .code_len    (staged_job.code_len),
      .code_step   (staged_job.code_step),
      .log_n       (staged_job.log_n),
      .padded      (staged_job.padded),
      .blocks      (staged_job.blocks),
      .bin_count   (staged_job.bin_count),
      .excl        (staged_job.excl),
      .cap_len     (cap_len_q),
      .cap_rate    (cap_rate_q),
      .job_ok      (job_ok),
      .job_need_len(job_need_len),
      .cap_ok      (cap_ok)
  );

  // Launch the command bits of a CMD write
  assign cmd_launch = reg_write && (reg_index_q == R_CMD) && req_wstrb[0]
      && (req_wdata[3:0] != 4'b0000);

  spt_acq_reg_cmd #(
      .NEED_LEN_W(NEED_LEN_W)
  ) u_cmd (
      .clk         (clk),
      .rst_n       (rst_n),
      .launch      (cmd_launch),
      .launch_bits (req_wdata[3:0]),
      .busy        (cmd_busy),
      .capture_busy(capture_busy),
      .snap_valid  (snap_valid),
      .snap_len    (cap.snap_len),
      .capture_len (capture_len_q),
      .jobs_queued (job.queued),
      .job_ok      (job_ok),
      .job_need_len(job_need_len),
      .cap_ok      (cap_ok),
      .abort       (cmd_abort),
      .capture     (cmd_capture),
      .push        (cmd_push),
      .pwr_restart (cmd_pwr_restart),
      .refuse      (cmd_refuse),
      .refuse_cause(refuse_cause)
  );

  // Remember an accepted capture until the intake shows it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_launched_q <= 1'b0;
    end else if (cmd_capture) begin
      capture_launched_q <= 1'b1;
    end else if (cap.busy || cap.done) begin
      capture_launched_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_len_q <= '0;
    end else if (cmd_capture) begin
      capture_len_q <= cap_len_q;
    end
  end

  // Drive the capture settings
  assign cap.start = cmd_capture;
  assign cap.timed = cap_timed_q;
  assign cap.at = {cap_at_hi_q, cap_at_lo_q};
  assign cap.len = cap_len_q;
  assign cap.rate = cap_rate_q;
  assign cap.shift = cap_shift_q;
  assign cap.pwr_restart = cmd_pwr_restart;

  always_comb begin
    if (cap_pwr_log_q >= 5'(PWR_LOG_MIN) && cap_pwr_log_q <= 5'(PWR_LOG_MAX)) begin
      cap.pwr_log = cap_pwr_log_q;
    end else begin
      cap.pwr_log = PWR_LOG_DEFAULT;
    end
  end

  // Hand jobs to the sequencer
  assign job.push  = cmd_push;
  assign job.job   = staged_job;
  assign job.abort = cmd_abort;

  // Collect the interrupt causes
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_JOB_DONE] = events.job_done;
    irq_set[IRQ_DETECT] = events.detect;
    irq_set[IRQ_CAPTURE_DONE] = cap.done;
    irq_set[IRQ_REFUSED] = cmd_refuse;
    irq_set[IRQ_PARITY] = events.parity;
  end

  assign irq_clear = (reg_write && reg_index_q == R_IRQ_STATUS)
      ? (req_wdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0]) : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (reg_write && reg_index_q == R_IRQ_ENABLE)
      ? merged[IRQ_W-1:0] : irq_enable_q;

  // Register the level one cycle ahead, so irq follows the two registers exactly
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = rst_n && irq_q;

endmodule
