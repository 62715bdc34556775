// Channel command sequencer

module spt_reg_cmd
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // command from the register front end
    input  logic                    cmd_req,
    input  cmd_op_e                 cmd_op,
    input  logic    [CHANNEL_W-1:0] cmd_channel,
    output logic                    cmd_done,

    // channel word RAM
    output logic                             ram_en,
    output logic [CHANNEL_W+CHAN_WORD_W-1:0] ram_addr,
    input  logic [             AXI_DATA_W:0] ram_rdata,

    // monitor word RAM
    output logic                            mon_en,
    output logic [CHANNEL_W+MON_WORD_W-1:0] mon_addr,
    input  logic [            AXI_DATA_W:0] mon_rdata,

    // channel state
    output logic        [CHANNEL_W-1:0] sel_channel,
    input  logic                        sel_running,
    input  logic                        sel_busy,
    input  logic                        sel_committed,
    input  logic                        sel_notify,
    input  logic        [SESSION_W-1:0] sel_session,
    input  logic        [    GEN_W-1:0] sel_gen,
    input  chan_fixed_t                 sel_fixed,

    output logic                        upd_valid,
    output chan_upd_e                   upd_kind,
    output logic        [CHANNEL_W-1:0] upd_channel,
    output cause_e                      upd_cause,
    output chan_fixed_t                 upd_fixed,

    input  logic                 kill_valid,
    input  logic [CHANNEL_W-1:0] kill_channel,
    output logic                 kill_ack,

    input logic [BLOCK_TAG_W-1:0] fill_block,

    // engine mailbox
    output logic                     hcmd_valid,
    output logic      [ENGINE_W-1:0] hcmd_engine,
    output host_cmd_t                hcmd,

    // configuration copy to the loop processor
    output logic                  cfg_valid,
    output logic [ CHANNEL_W-1:0] cfg_channel,
    output logic                  cfg_bank,
    output logic [CFG_WORD_W-1:0] cfg_word,
    output logic [          31:0] cfg_data,

    // refused command
    output logic                   refuse_valid,
    output logic   [CHANNEL_W-1:0] refuse_channel,
    output cause_e                 refuse_cause
);

  localparam int unsigned CHECK_CYCLES = 6;
  localparam int unsigned CHECK_COUNT_W = 3;
  localparam int unsigned M_W = 4;
  localparam int unsigned KAPPA_W = 8;
  localparam int unsigned FACTOR_W = KAPPA_W + 2;
  localparam int unsigned LIMIT_W = KAPPA_W + 1;
  localparam int unsigned SPACING_W = 31;
  localparam int unsigned SPREAD_W = M_W + SPACING_W;
  localparam int unsigned SPLIT = 18;
  localparam int unsigned SPREAD_LOW_W = M_W + SPLIT;
  localparam int unsigned SPREAD_HIGH_W = SPREAD_W - SPLIT;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned NUM_CHUNKS = 3;
  localparam int unsigned PART_W = FACTOR_W / 2;
  localparam int unsigned NUM_PARTS = 2;
  localparam int unsigned CHUNK_PART_W = CHUNK_W + PART_W;
  localparam int unsigned CHUNK_PRODUCT_W = CHUNK_W + FACTOR_W;
  localparam int unsigned SPREAD_PAD_W = NUM_CHUNKS * CHUNK_W;
  localparam int unsigned TOP_W = CHUNK_PRODUCT_W + 1;
  localparam int unsigned TOP_SHIFT = 32 - (NUM_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned EPOCH_PRODUCT_W = 8 + CODE_CHIP_W;
  localparam int unsigned NUM_KAPPA = 2;
  localparam int unsigned KAPPA_PULL = 0;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned STEP_SHIFT = 16;
  localparam int unsigned SWEEP_W = COUNT_W + STEP_W;
  localparam int unsigned SWEEP_TOP_W = SWEEP_W - STEP_SHIFT;
  localparam int unsigned SWEEP_CHIPS = 3;
  localparam int unsigned PULL_SPAN_W = M_W + STEP_W;
  localparam int unsigned NUM_PULL_CHUNKS = 2;
  localparam int unsigned PULL_CHUNK_W = PULL_SPAN_W / NUM_PULL_CHUNKS;
  localparam int unsigned PULL_PART_W = PULL_CHUNK_W + PART_W;
  localparam int unsigned PULL_PRODUCT_W = PULL_CHUNK_W + FACTOR_W;
  localparam int unsigned PULL_TOP_W = PULL_SPAN_W + FACTOR_W - STEP_SHIFT;
  localparam logic [CODE_CHIP_W-1:0] CODE_LEN_MAX = CODE_CHIP_W'(MAX_CODE_LEN);
  localparam logic [SEC_LEN_W-1:0] SEC_LEN_MAX = SEC_LEN_W'(MAX_SEC_LEN);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_COMMIT_READ,
    ST_COMMIT_CHECK,
    ST_COMMIT_COPY,
    ST_COMMIT_APPLY,
    ST_START_READ,
    ST_START_CHECK,
    ST_START_APPLY,
    ST_STOP_APPLY,
    ST_NOTIFY,
    ST_REFUSE,
    ST_DONE
  } state_e;

  state_e                            state_q;
  logic        [      CHANNEL_W-1:0] channel_q;
  logic        [    CHAN_WORD_W-1:0] word_q;
  logic        [  CHECK_COUNT_W-1:0] wait_q;
  cause_e                            cause_q;

  // RAM read pipe
  logic                              commit_read;
  logic                              mon_pick;
  logic                              rd_valid_q;
  logic                              rd_copy_q;
  logic                              rd_mon_q;
  logic        [    CHAN_WORD_W-1:0] rd_word_q;
  logic        [       AXI_DATA_W:0] rd_data;
  logic                              rd_parity_bad;
  logic                              parity_bad_q;

  // Captured fields
  chan_fixed_t                       fixed_q;
  logic        [               31:0] spacing_q;
  logic        [        KAPPA_W-1:0] kappa_q         [      NUM_KAPPA];
  logic        [         STEP_W-1:0] rec_step_q;
  logic        [        COUNT_W-1:0] rec_count_q;
  logic        [               31:0] ho_start_q;
  logic        [    CODE_CHIP_W-1:0] ho_chip_q;
  logic        [    CODE_CHIP_W-1:0] ho_echip_q;
  logic        [               31:0] ho_frac_q;
  logic        [               31:0] ho_code_rate_q;
  logic        [               31:0] ho_phase_q;
  logic        [               31:0] ho_carr_rate_q;
  logic        [                7:0] ho_ecount_q;
  logic        [    SEC_INDEX_W-1:0] ho_sec_q;

  // Commit checks
  logic                              bad_field_q;
  logic                              bad_running_q;
  logic                              bad_field_b_q;
  logic                              bad_epochs_q;
  logic                              boc_a_q;
  logic                              boc_b_q;
  logic                              boc_c_q;
  logic        [EPOCH_PRODUCT_W-1:0] epoch_product_q;
  logic        [            M_W-1:0] mode_m_q;
  logic        [   SPREAD_LOW_W-1:0] spread_low_q;
  logic        [  SPREAD_HIGH_W-1:0] spread_high_q;
  logic        [   SPREAD_PAD_W-1:0] spread_q;
  logic        [       FACTOR_W-1:0] factor_a_q      [      NUM_KAPPA];
  logic        [        LIMIT_W-1:0] limit_a_q       [      NUM_KAPPA];
  logic        [        LIMIT_W-1:0] limit_b_q       [      NUM_KAPPA];
  logic        [        LIMIT_W-1:0] limit_c_q       [      NUM_KAPPA];
  logic        [   CHUNK_PART_W-1:0] chunk_part_q    [      NUM_KAPPA] [NUM_CHUNKS] [NUM_PARTS];
  logic        [CHUNK_PRODUCT_W-1:0] chunk_product_q [      NUM_KAPPA] [NUM_CHUNKS];
  logic        [          TOP_W-1:0] middle_q        [      NUM_KAPPA];
  logic        [          TOP_W-1:0] top_q           [      NUM_KAPPA];
  logic        [    PULL_SPAN_W-1:0] pull_span_q;
  logic        [    PULL_PART_W-1:0] pull_part_q     [NUM_PULL_CHUNKS] [ NUM_PARTS];
  logic        [ PULL_PRODUCT_W-1:0] pull_product_q  [NUM_PULL_CHUNKS];
  logic        [     PULL_TOP_W-1:0] pull_top;
  logic        [    SWEEP_TOP_W-1:0] sweep_top_q;
  logic                              no_offsets_q;
  logic                              short_sweep_q;
  logic                              bad_recovery_q;
  logic                              bad_config_b;
  logic                              bad_config_c_q;
  logic                              bad_kappa;
  logic                              commit_bad;

  // Start checks
  logic                              bad_handover_q;
  logic        [    BLOCK_TAG_W-1:0] lead_q;
  logic                              start_late;
  logic                              wait_over;

  host_cmd_t                         hcmd_next;

  assign sel_channel = (state_q != ST_IDLE) ? channel_q : kill_valid ? kill_channel : cmd_channel;

  // Read one word a cycle, the commit taking the monitor words last
  assign commit_read = (state_q == ST_COMMIT_READ) || (state_q == ST_COMMIT_COPY);
  assign mon_pick = word_q >= WORD_FIRST_MON;
  assign ram_en = (commit_read && !mon_pick) || (state_q == ST_START_READ);
  assign ram_addr = {channel_q, word_q};
  assign mon_en = commit_read && mon_pick;
  assign mon_addr = {channel_q, MON_WORD_W'(word_q - WORD_FIRST_MON)};
  assign rd_data = rd_mon_q ? mon_rdata : ram_rdata;
  assign rd_parity_bad = ^rd_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_copy_q  <= 1'b0;
      rd_mon_q   <= 1'b0;
    end else begin
      rd_valid_q <= ram_en || mon_en;
      rd_copy_q  <= state_q == ST_COMMIT_COPY;
      rd_mon_q   <= mon_en;
    end
  end

  always_ff @(posedge clk) begin
    rd_word_q <= word_q;
  end

  // Capture the fields the checks and commands need
  always_ff @(posedge clk) begin
    if (rd_valid_q && !rd_copy_q && rd_mon_q) begin
      if (rd_word_q == WORD_REC0) begin
        rec_step_q  <= rd_data[15:0];
        rec_count_q <= rd_data[23:16];
      end
    end else if (rd_valid_q && !rd_copy_q) begin
      case (rd_word_q)
        WORD_MODE: begin
          fixed_q.boc   <= rd_data[0];
          fixed_q.boc_m <= rd_data[7:4];
        end
        WORD_CODE: begin
          fixed_q.code_len  <= rd_data[13:0];
          fixed_q.epoch_len <= rd_data[29:16];
        end
        WORD_INTEG: begin
          fixed_q.integ_epochs <= rd_data[7:0];
          fixed_q.epochs_per_code <= rd_data[15:8];
          fixed_q.sec_len <= rd_data[27:16];
        end
        WORD_SPACING: spacing_q <= rd_data[31:0];
        WORD_KAPPA: begin
          kappa_q[0] <= rd_data[7:0];
          kappa_q[1] <= rd_data[15:8];
        end
        WORD_HO_START: ho_start_q <= rd_data[31:0];
        WORD_HO_CHIP: begin
          ho_chip_q  <= rd_data[13:0];
          ho_echip_q <= rd_data[29:16];
        end
        WORD_HO_FRAC: ho_frac_q <= rd_data[31:0];
        WORD_HO_CODE_RATE: ho_code_rate_q <= rd_data[31:0];
        WORD_HO_PHASE: ho_phase_q <= rd_data[31:0];
        WORD_HO_CARR_RATE: ho_carr_rate_q <= rd_data[31:0];
        WORD_HO_COUNTS: begin
          ho_ecount_q <= rd_data[7:0];
          ho_sec_q <= rd_data[26:16];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE) begin
      parity_bad_q <= 1'b0;
    end else if (rd_valid_q && !rd_copy_q && rd_parity_bad) begin
      parity_bad_q <= 1'b1;
    end
  end

  // Check the fields, first stage
  always_ff @(posedge clk) begin
    bad_field_q <= (fixed_q.boc && (fixed_q.boc_m[0] || (fixed_q.boc_m < 4'd2)
                                      || (fixed_q.boc_m > 4'd12)))
                || (fixed_q.code_len == '0) || (fixed_q.code_len > CODE_LEN_MAX)
                || (fixed_q.epoch_len == '0) || (fixed_q.integ_epochs == '0)
                || (fixed_q.sec_len > SEC_LEN_MAX)
                || (!SECONDARY_ENABLE && (fixed_q.sec_len != '0))
                || spacing_q[31];
    bad_running_q <= sel_running && ((fixed_q.boc != sel_fixed.boc)
                                     || (fixed_q.boc_m != sel_fixed.boc_m)
                                     || (fixed_q.code_len != sel_fixed.code_len)
                                     || (fixed_q.epoch_len != sel_fixed.epoch_len)
                                     || (fixed_q.sec_len != sel_fixed.sec_len)
                                     || (fixed_q.epochs_per_code != sel_fixed.epochs_per_code));
    epoch_product_q <= fixed_q.epochs_per_code * fixed_q.epoch_len;
    mode_m_q <= fixed_q.boc_m;
    boc_a_q <= fixed_q.boc;
    for (int k = 0; k < NUM_KAPPA; k++) begin
      factor_a_q[k] <= FACTOR_W'(512) - FACTOR_W'(kappa_q[k]);
      limit_a_q[k]  <= LIMIT_W'(256) - LIMIT_W'(kappa_q[k]);
    end
  end

  // Kappa rule M * SPACING * (512 - k) >= 2^32 * (256 - k), in products of 12-bit chunks
  // The mode, spacing and kappa words are read more than 20 cycles before the decision, so this
  // pipeline may run deeper than the six check cycles.
  always_ff @(posedge clk) begin
    bad_field_b_q <= bad_field_q || bad_running_q;
    bad_epochs_q <= epoch_product_q != EPOCH_PRODUCT_W'(fixed_q.code_len);
    boc_b_q <= boc_a_q;
    boc_c_q <= boc_b_q;
    bad_config_c_q <= bad_config_b;
    spread_low_q <= mode_m_q * spacing_q[SPLIT-1:0];
    spread_high_q <= mode_m_q * spacing_q[SPACING_W-1:SPLIT];
    spread_q <= SPREAD_PAD_W'({
      spread_high_q + SPREAD_HIGH_W'(spread_low_q[SPREAD_LOW_W-1:SPLIT]), spread_low_q[SPLIT-1:0]
    });
    for (int k = 0; k < NUM_KAPPA; k++) begin
      for (int chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          chunk_part_q[k][chunk][part] <= spread_q[chunk*CHUNK_W+:CHUNK_W]
                                        * factor_a_q[k][part*PART_W+:PART_W];
        end
        chunk_product_q[k][chunk] <= CHUNK_PRODUCT_W'(chunk_part_q[k][chunk][0])
                                   + (CHUNK_PRODUCT_W'(chunk_part_q[k][chunk][1]) << PART_W);
      end
      middle_q[k] <= TOP_W'(chunk_product_q[k][1]) + TOP_W'(chunk_product_q[k][0] >> CHUNK_W);
      top_q[k] <= TOP_W'(chunk_product_q[k][2]) + TOP_W'(middle_q[k] >> CHUNK_W);
      limit_b_q[k] <= limit_a_q[k];
      limit_c_q[k] <= limit_b_q[k];
    end
  end

  // Check the recovery step against the pull-in kappa and the sweep against three chips.
  // COUNT 0 is refused, because (COUNT - 1) * STEP is then negative. The recovery word is read
  // third to last, so this pipeline has two cycles to spare.
  always_ff @(posedge clk) begin
    pull_span_q  <= mode_m_q * rec_step_q;
    sweep_top_q  <= SWEEP_TOP_W'((SWEEP_W'(rec_count_q - 1'b1) * rec_step_q) >> STEP_SHIFT);
    no_offsets_q <= rec_count_q == '0;
    for (int chunk = 0; chunk < NUM_PULL_CHUNKS; chunk++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        pull_part_q[chunk][part] <= pull_span_q[chunk*PULL_CHUNK_W+:PULL_CHUNK_W]
                                  * factor_a_q[KAPPA_PULL][part*PART_W+:PART_W];
      end
      pull_product_q[chunk] <= PULL_PRODUCT_W'(pull_part_q[chunk][0])
                             + (PULL_PRODUCT_W'(pull_part_q[chunk][1]) << PART_W);
    end
    short_sweep_q  <= no_offsets_q || (sweep_top_q < SWEEP_TOP_W'(SWEEP_CHIPS));
    bad_recovery_q <= short_sweep_q || (pull_top >= PULL_TOP_W'(limit_b_q[KAPPA_PULL]));
  end

  assign pull_top = PULL_TOP_W'((pull_product_q[1] + (pull_product_q[0] >> PULL_CHUNK_W))
                                >> (STEP_SHIFT - PULL_CHUNK_W));

  assign bad_config_b = bad_field_b_q || bad_epochs_q;

  always_comb begin
    bad_kappa = 1'b0;
    for (int k = 0; k < NUM_KAPPA; k++) begin
      bad_kappa |= (top_q[k] >> TOP_SHIFT) >= TOP_W'(limit_c_q[k]);
    end
  end

  assign commit_bad = bad_config_c_q || (boc_c_q && (bad_kappa || bad_recovery_q));

  // Check the handover against the committed configuration
  always_ff @(posedge clk) begin
    bad_handover_q <= (ho_chip_q >= sel_fixed.code_len) || (ho_echip_q >= sel_fixed.epoch_len)
                   || (ho_ecount_q >= sel_fixed.integ_epochs)
                   || ((sel_fixed.sec_len != '0) ? (SEC_LEN_W'(ho_sec_q) >= sel_fixed.sec_len)
                                                 : (ho_sec_q != '0));
    lead_q <= ho_start_q - fill_block;
  end

  assign start_late = lead_q[BLOCK_TAG_W-1] || (lead_q == '0);
  assign wait_over  = wait_q == CHECK_COUNT_W'(CHECK_CYCLES - 1);

  // Sequence the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      channel_q <= '0;
      word_q <= '0;
      wait_q <= '0;
      cause_q <= CAUSE_NONE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (!kill_valid && cmd_req) begin
            channel_q <= cmd_channel;
            wait_q <= '0;
            case (cmd_op)
              OP_COMMIT: begin
                if (sel_busy) begin
                  cause_q <= CAUSE_BUSY;
                  state_q <= ST_REFUSE;
                end else begin
                  word_q  <= WORD_MODE;
                  state_q <= ST_COMMIT_READ;
                end
              end
              OP_START: begin
                word_q  <= WORD_HO_START;
                state_q <= ST_START_READ;
              end
              OP_STOP: state_q <= ST_STOP_APPLY;
              default: state_q <= ST_DONE;
            endcase
          end
        end

        ST_COMMIT_READ: begin
          word_q <= word_q + 1'b1;
          if (word_q == WORD_LAST_COPY) begin
            state_q <= ST_COMMIT_CHECK;
          end
        end

        ST_COMMIT_CHECK: begin
          wait_q <= wait_q + 1'b1;
          if (wait_over) begin
            word_q <= WORD_MODE;
            if (parity_bad_q) begin
              cause_q <= CAUSE_PARITY;
              state_q <= ST_REFUSE;
            end else if (commit_bad) begin
              cause_q <= CAUSE_CONFIG;
              state_q <= ST_REFUSE;
            end else begin
              state_q <= ST_COMMIT_COPY;
            end
          end
        end

        ST_COMMIT_COPY: begin
          word_q <= word_q + 1'b1;
          if (word_q == WORD_LAST_COPY) begin
            state_q <= ST_COMMIT_APPLY;
          end
        end

        ST_COMMIT_APPLY: state_q <= ST_DONE;

        ST_START_READ: begin
          word_q <= word_q + 1'b1;
          if (word_q == WORD_HO_COUNTS) begin
            state_q <= ST_START_CHECK;
          end
        end

        ST_START_CHECK: begin
          wait_q <= wait_q + 1'b1;
          if (wait_over) begin
            if (!sel_committed) begin
              cause_q <= CAUSE_CONFIG;
              state_q <= ST_REFUSE;
            end else if (parity_bad_q) begin
              cause_q <= CAUSE_PARITY;
              state_q <= ST_REFUSE;
            end else if (bad_handover_q) begin
              cause_q <= CAUSE_CONFIG;
              state_q <= ST_REFUSE;
            end else if (start_late) begin
              cause_q <= CAUSE_START_LATE;
              state_q <= ST_REFUSE;
            end else begin
              state_q <= ST_START_APPLY;
            end
          end
        end

        ST_START_APPLY: state_q <= ST_NOTIFY;

        ST_STOP_APPLY: state_q <= ST_NOTIFY;

        // Finish once the loop processor has the new session
        ST_NOTIFY: begin
          if (!sel_notify) begin
            state_q <= ST_DONE;
          end
        end

        ST_REFUSE: state_q <= ST_DONE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign cmd_done = state_q == ST_DONE;
  assign kill_ack = (state_q == ST_IDLE) && kill_valid;

  // Channel state changes
  always_comb begin
    upd_valid = 1'b0;
    upd_kind  = UPD_REFUSE;
    case (state_q)
      ST_COMMIT_APPLY: begin
        upd_valid = 1'b1;
        upd_kind  = UPD_COMMIT;
      end
      ST_START_APPLY: begin
        upd_valid = 1'b1;
        upd_kind  = UPD_START;
      end
      ST_STOP_APPLY: begin
        upd_valid = 1'b1;
        upd_kind  = UPD_STOP;
      end
      ST_REFUSE: begin
        upd_valid = 1'b1;
        upd_kind  = UPD_REFUSE;
      end
      default: ;
    endcase
  end

  assign upd_channel = channel_q;
  assign upd_cause = cause_q;
  assign upd_fixed = fixed_q;

  assign refuse_valid = state_q == ST_REFUSE;
  assign refuse_channel = channel_q;
  assign refuse_cause = cause_q;

  // Engine mailbox writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hcmd_valid <= 1'b0;
    end else begin
      hcmd_valid <= kill_ack || (state_q == ST_COMMIT_APPLY) || (state_q == ST_START_APPLY)
                 || (state_q == ST_STOP_APPLY);
    end
  end

  always_comb begin
    hcmd_next = '0;
    hcmd_next.slot = sel_channel[SLOT_W-1:0];
    hcmd_next.gen = sel_gen;
    case (state_q)
      ST_COMMIT_APPLY: begin
        hcmd_next.kind = CMD_CONFIG;
        hcmd_next.session = sel_session;
        hcmd_next.gen = sel_gen + 1'b1;
        hcmd_next.cfg = '{
            boc: fixed_q.boc,
            boc_m: fixed_q.boc_m,
            code_len: fixed_q.code_len,
            epoch_len: fixed_q.epoch_len,
            integ_epochs: fixed_q.integ_epochs,
            sec_len: fixed_q.sec_len,
            half_spacing: spacing_q
        };
      end
      ST_START_APPLY: begin
        hcmd_next.kind = CMD_START;
        hcmd_next.session = sel_session + 1'b1;
        hcmd_next.start_block = ho_start_q;
        hcmd_next.init = '{
            carrier_phase: ho_phase_q,
            carrier_cycles: '0,
            carrier_rate: ho_carr_rate_q,
            code_chip: ho_chip_q,
            code_frac: ho_frac_q,
            code_rate: ho_code_rate_q,
            epoch_chip: ho_echip_q,
            epoch_count: ho_ecount_q,
            sec_index: ho_sec_q
        };
      end
      ST_STOP_APPLY: begin
        hcmd_next.kind = CMD_STOP;
        hcmd_next.session = sel_session + 1'b1;
      end
      default: begin
        hcmd_next.kind = CMD_STOP;
        hcmd_next.session = sel_session;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    hcmd_engine <= sel_channel[CHANNEL_W-1:SLOT_W];
    hcmd <= hcmd_next;
  end

  // Configuration copy, one word a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_valid <= 1'b0;
    end else begin
      cfg_valid <= rd_valid_q && rd_copy_q;
    end
  end

  always_ff @(posedge clk) begin
    cfg_channel <= channel_q;
    cfg_bank <= !sel_gen[0];
    cfg_word <= rd_word_q;
    cfg_data <= rd_data[31:0];
  end

endmodule
