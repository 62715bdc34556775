// Scheduler command and update mailboxes

module spt_sch_mbox
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // writers
    input logic      cmd_valid,
    input host_cmd_t cmd,
    input logic      upd_valid,
    input nco_upd_t  upd,

    // block being correlated
    input logic [BLOCK_TAG_W-1:0] corr_block,

    // slot read at context load
    input  logic        [   SLOT_W-1:0] sel_slot,
    output logic                        sel_start_due,
    output nco_state_t                  sel_start_init,
    output logic        [SESSION_W-1:0] sel_start_session,
    output logic                        sel_stop,
    output eng_cfg_t                    sel_cfg,
    output logic        [    GEN_W-1:0] sel_gen,
    output logic                        sel_upd_valid,
    output logic        [SESSION_W-1:0] sel_upd_session,
    output logic        [         31:0] sel_upd_code_rate,
    output logic signed [         31:0] sel_upd_carrier_rate,
    output logic signed [         33:0] sel_upd_code_step,
    output logic                        sel_upd_now,
    output logic                        sel_upd_late,

    // consumption at context load
    input logic take,
    input logic take_start,
    input logic take_stop,
    input logic take_upd,

    // clears from channel stops
    input logic [CHANNELS_PER_ENGINE-1:0] disarm,
    input logic [CHANNELS_PER_ENGINE-1:0] unstop,

    // per-slot view
    output logic [CHANNELS_PER_ENGINE-1:0] start_due,
    output logic [CHANNELS_PER_ENGINE-1:0] stop_pend,
    output logic [          SESSION_W-1:0] start_session[CHANNELS_PER_ENGINE]
);

  logic        [CHANNELS_PER_ENGINE-1:0] start_arm;
  nco_state_t                            start_init      [CHANNELS_PER_ENGINE];
  logic        [        BLOCK_TAG_W-1:0] start_block     [CHANNELS_PER_ENGINE];
  eng_cfg_t                              cfg_latest      [CHANNELS_PER_ENGINE];
  logic        [              GEN_W-1:0] gen_latest      [CHANNELS_PER_ENGINE];
  logic        [CHANNELS_PER_ENGINE-1:0] upd_held;
  logic        [          SESSION_W-1:0] upd_session     [CHANNELS_PER_ENGINE];
  logic        [        BLOCK_TAG_W-1:0] upd_apply       [CHANNELS_PER_ENGINE];
  logic        [                   31:0] upd_code_rate   [CHANNELS_PER_ENGINE];
  logic signed [                   31:0] upd_carrier_rate[CHANNELS_PER_ENGINE];
  logic signed [                   33:0] upd_code_step   [CHANNELS_PER_ENGINE];
  logic        [CHANNELS_PER_ENGINE-1:0] upd_now_q;
  logic        [CHANNELS_PER_ENGINE-1:0] upd_late_q;
  logic                                  write_now;
  logic                                  write_late;
  logic        [CHANNELS_PER_ENGINE-1:0] take_sel;

  // Compare every slot against the block
  always_comb begin
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
      start_due[s] = start_arm[s] && (start_block[s] == corr_block);
      take_sel[s]  = take && (sel_slot == SLOT_W'(s));
    end
  end

  // Register where each update stands against the block, a written one by its new block
  // The flags lag a change of the block by one cycle, in which the scheduler takes no slot.
  assign write_now  = upd.apply_block == corr_block;
  assign write_late = block_before(upd.apply_block, corr_block);

  always_ff @(posedge clk) begin
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
      if (upd_valid && (upd.slot == SLOT_W'(s))) begin
        upd_now_q[s]  <= write_now;
        upd_late_q[s] <= write_late;
      end else begin
        upd_now_q[s]  <= upd_apply[s] == corr_block;
        upd_late_q[s] <= block_before(upd_apply[s], corr_block);
      end
    end
  end

  // Set and clear the flags, a write winning over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_arm <= '0;
      stop_pend <= '0;
      upd_held  <= '0;
    end else begin
      for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
        if ((take_sel[s] && take_start) || disarm[s]) start_arm[s] <= 1'b0;
        if ((take_sel[s] && take_stop) || unstop[s]) stop_pend[s] <= 1'b0;
        if (take_sel[s] && take_upd) upd_held[s] <= 1'b0;

        if (cmd_valid && (cmd.slot == SLOT_W'(s))) begin
          case (cmd.kind)
            CMD_START: start_arm[s] <= 1'b1;
            CMD_STOP: begin
              start_arm[s] <= 1'b0;
              stop_pend[s] <= 1'b1;
            end
            default:   ;
          endcase
        end

        if (upd_valid && (upd.slot == SLOT_W'(s))) upd_held[s] <= 1'b1;
      end
    end
  end

  // Keep the latest committed generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CHANNELS_PER_ENGINE; s++) gen_latest[s] <= '0;
    end else if (cmd_valid && (cmd.kind == CMD_CONFIG)) begin
      gen_latest[cmd.slot] <= cmd.gen;
    end
  end

  // Store the payloads
  always_ff @(posedge clk) begin
    if (cmd_valid && (cmd.kind == CMD_CONFIG)) cfg_latest[cmd.slot] <= cmd.cfg;

    if (cmd_valid && (cmd.kind == CMD_START)) begin
      start_init[cmd.slot]    <= cmd.init;
      start_session[cmd.slot] <= cmd.session;
      start_block[cmd.slot]   <= cmd.start_block;
    end

    if (upd_valid) begin
      upd_session[upd.slot]      <= upd.session;
      upd_apply[upd.slot]        <= upd.apply_block;
      upd_code_rate[upd.slot]    <= upd.code_rate;
      upd_carrier_rate[upd.slot] <= upd.carrier_rate;
      upd_code_step[upd.slot]    <= upd.code_step;
    end
  end

  // Select the slot being loaded
  assign sel_start_due        = start_due[sel_slot];
  assign sel_start_init       = start_init[sel_slot];
  assign sel_start_session    = start_session[sel_slot];
  assign sel_stop             = stop_pend[sel_slot];
  assign sel_cfg              = cfg_latest[sel_slot];
  assign sel_gen              = gen_latest[sel_slot];
  assign sel_upd_valid        = upd_held[sel_slot];
  assign sel_upd_session      = upd_session[sel_slot];
  assign sel_upd_code_rate    = upd_code_rate[sel_slot];
  assign sel_upd_carrier_rate = upd_carrier_rate[sel_slot];
  assign sel_upd_code_step    = upd_code_step[sel_slot];
  assign sel_upd_now          = upd_now_q[sel_slot];
  assign sel_upd_late         = upd_late_q[sel_slot];

endmodule
