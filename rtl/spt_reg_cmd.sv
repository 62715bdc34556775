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
  localparam int unsigned KAPPA_W = 8;
  localparam int unsigned NUM_KAPPA = 2;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned COUNT_W = 8;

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

  state_e                          state_q;
  logic        [    CHANNEL_W-1:0] channel_q;
  logic        [  CHAN_WORD_W-1:0] word_q;
  logic        [CHECK_COUNT_W-1:0] wait_q;
  cause_e                          cause_q;

  // RAM read pipe
  logic                            commit_read;
  logic                            mon_pick;
  logic                            rd_valid_q;
  logic                            rd_copy_q;
  logic                            rd_mon_q;
  logic        [  CHAN_WORD_W-1:0] rd_word_q;
  logic        [     AXI_DATA_W:0] rd_data;
  logic                            rd_parity_bad;
  logic                            parity_bad_q;

  // Captured fields
  chan_fixed_t                     fixed_q;
  logic        [             31:0] spacing_q;
  logic        [      KAPPA_W-1:0] kappa_q        [NUM_KAPPA];
  logic        [       STEP_W-1:0] rec_step_q;
  logic        [      COUNT_W-1:0] rec_count_q;
  logic        [              3:0] avg_shift_q;
  logic        [              7:0] settle_q;
  logic        [             31:0] ho_start_q;
  logic        [  CODE_CHIP_W-1:0] ho_chip_q;
  logic        [  CODE_CHIP_W-1:0] ho_echip_q;
  logic        [             31:0] ho_frac_q;
  logic        [             31:0] ho_code_rate_q;
  logic        [             31:0] ho_phase_q;
  logic        [             31:0] ho_carr_rate_q;
  logic        [              7:0] ho_ecount_q;
  logic        [  SEC_INDEX_W-1:0] ho_sec_q;

  // Check results
  logic                            commit_bad;
  logic                            bad_handover;
  logic                            start_late;
  logic                            wait_over;

  host_cmd_t                       hcmd_next;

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
        WORD_MON0: avg_shift_q <= rd_data[11:8];
        WORD_MON1: settle_q <= rd_data[31:24];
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

  // Check the commit and the start
  spt_reg_check #(
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_check (
      .clk         (clk),
      .fixed       (fixed_q),
      .spacing     (spacing_q),
      .kappa_pull  (kappa_q[0]),
      .kappa_track (kappa_q[1]),
      .rec_step    (rec_step_q),
      .rec_count   (rec_count_q),
      .avg_shift   (avg_shift_q),
      .settle      (settle_q),
      .sel_running (sel_running),
      .sel_fixed   (sel_fixed),
      .ho_start    (ho_start_q),
      .ho_chip     (ho_chip_q),
      .ho_echip    (ho_echip_q),
      .ho_ecount   (ho_ecount_q),
      .ho_sec      (ho_sec_q),
      .fill_block  (fill_block),
      .commit_bad  (commit_bad),
      .bad_handover(bad_handover),
      .start_late  (start_late)
  );

  assign wait_over = wait_q == CHECK_COUNT_W'(CHECK_CYCLES - 1);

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
            end else if (bad_handover) begin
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
