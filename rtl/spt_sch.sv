// Engine slot scheduler

module spt_sch
  import spt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX     = 0,
    parameter bit          SECONDARY_ENABLE = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          spt_block_if.engine block,
          spt_meas_if.engine  meas,
          spt_host_if.engine  host,
          spt_upd_if.engine   upd,
          spt_slot_if.sch     slot,

    output logic [POWER_W-1:0] power_ref,

    // sample buffer read port
    output logic                  buf_rd_req,
    output logic [BUF_ADDR_W-1:0] buf_rd_addr,
    input  logic                  buf_rd_grant,
    input  logic                  buf_rd_valid,
    input  logic [BUF_WORD_W-1:0] buf_rd_data
);

  localparam int unsigned NUM_SLOTS = CHANNELS_PER_ENGINE;
  localparam int unsigned ENGINE_ID_W = CHANNEL_W - SLOT_W;
  localparam logic [ENGINE_ID_W-1:0] ENGINE_ID = ENGINE_ID_W'(ENGINE_INDEX);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BLOCK,
    ST_SELECT,
    ST_RUN
  } state_e;

  function automatic logic [SLOT_W-1:0] lowest(input logic [NUM_SLOTS-1:0] mask);
    lowest = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) lowest = SLOT_W'(s);
    end
  endfunction

  state_e                        state;

  // block being correlated
  logic        [BLOCK_TAG_W-1:0] corr_block;
  logic                          meas_hit_q;
  logic        [   OFFSET_W-1:0] meas_offset_q;

  // channel state
  logic        [  NUM_SLOTS-1:0] running;
  logic        [  NUM_SLOTS-1:0] candidates;
  logic        [  SESSION_W-1:0] session              [NUM_SLOTS];
  logic        [     SLOT_W-1:0] cur_slot;

  // mailbox view
  logic        [     SLOT_W-1:0] sel;
  logic                          sel_start_due;
  nco_state_t                    sel_start_init;
  logic        [  SESSION_W-1:0] sel_start_session;
  logic                          sel_stop;
  eng_cfg_t                      sel_cfg;
  logic        [      GEN_W-1:0] sel_gen;
  logic                          sel_upd_valid;
  logic        [  SESSION_W-1:0] sel_upd_session;
  logic        [           31:0] sel_upd_code_rate;
  logic signed [           31:0] sel_upd_carrier_rate;
  logic signed [           33:0] sel_upd_code_step;
  logic                          sel_upd_now;
  logic                          sel_upd_late;
  logic        [  NUM_SLOTS-1:0] start_due;
  logic        [  NUM_SLOTS-1:0] stop_pend;
  logic        [  SESSION_W-1:0] start_session        [NUM_SLOTS];
  logic        [  NUM_SLOTS-1:0] disarm;
  logic        [  NUM_SLOTS-1:0] unstop;

  // context store
  logic        [  NUM_SLOTS-1:0] remaining;
  logic                          target_valid;
  logic        [     SLOT_W-1:0] target_slot;
  logic                          target_hold;
  logic                          prefetch_valid;
  logic        [     SLOT_W-1:0] prefetch_slot;
  chan_ctx_t                     prefetch_ctx;
  logic                          prefetch_err;
  logic                          wb_en;

  // context load decision
  logic                          new_block;
  logic                          overrun;
  logic                          in_run;
  logic                          need_ctx;
  logic                          ctx_ready;
  logic                          take;
  logic                          take_load;
  logic                          take_parity;
  logic                          upd_match;
  logic                          upd_apply;
  logic                          upd_keep;
  logic                          take_upd;
  chan_ctx_t                     init_ctx;
  chan_ctx_t                     load_ctx;

  // code RAM and slot end
  logic                          code_rvalid;
  logic        [           31:0] code_rdata;
  logic                          code_rerr;
  logic                          code_own1;
  logic                          code_own2;
  logic                          kill_parity;
  logic                          kill_overrun;
  logic                          slot_end;

  // events
  logic        [  NUM_SLOTS-1:0] evt_pend;
  cause_e                        evt_cause            [NUM_SLOTS];
  logic        [  SESSION_W-1:0] evt_session          [NUM_SLOTS];
  logic        [  NUM_SLOTS-1:0] evt_set;
  cause_e                        evt_set_cause        [NUM_SLOTS];
  logic        [  SESSION_W-1:0] evt_set_session      [NUM_SLOTS];
  logic        [     SLOT_W-1:0] evt_slot;

  assign new_block = block.block_ready;
  assign overrun   = new_block && (state != ST_IDLE);
  assign in_run    = state == ST_RUN;

  // Mailboxes
  spt_sch_mbox u_mbox (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_valid           (host.cmd_valid),
      .cmd                 (host.cmd),
      .upd_valid           (upd.valid),
      .upd                 (upd.upd),
      .corr_block          (corr_block),
      .sel_slot            (sel),
      .sel_start_due       (sel_start_due),
      .sel_start_init      (sel_start_init),
      .sel_start_session   (sel_start_session),
      .sel_stop            (sel_stop),
      .sel_cfg             (sel_cfg),
      .sel_gen             (sel_gen),
      .sel_upd_valid       (sel_upd_valid),
      .sel_upd_session     (sel_upd_session),
      .sel_upd_code_rate   (sel_upd_code_rate),
      .sel_upd_carrier_rate(sel_upd_carrier_rate),
      .sel_upd_code_step   (sel_upd_code_step),
      .sel_upd_now         (sel_upd_now),
      .sel_upd_late        (sel_upd_late),
      .take                (take),
      .take_start          (sel_start_due),
      .take_stop           (1'b1),
      .take_upd            (take_upd),
      .disarm              (disarm),
      .unstop              (unstop),
      .start_due           (start_due),
      .stop_pend           (stop_pend),
      .start_session       (start_session)
  );

  // Prefetch the next running slot, or the first one of the next block
  assign remaining    = candidates & running;
  assign target_valid = running != '0;
  assign target_slot  = (remaining != '0) ? lowest(remaining) : lowest(running);
  assign target_hold  = in_run && (target_slot == cur_slot);
  assign wb_en        = in_run && slot.done && !kill_parity;

  spt_sch_ctx u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .target_valid  (target_valid),
      .target_slot   (target_slot),
      .target_hold   (target_hold),
      .consume       (take),
      .consume_slot  (sel),
      .flush         (overrun),
      .prefetch_valid(prefetch_valid),
      .prefetch_slot (prefetch_slot),
      .prefetch_ctx  (prefetch_ctx),
      .prefetch_err  (prefetch_err),
      .wb_en         (wb_en),
      .wb_slot_in    (cur_slot),
      .wb_ctx_in     (slot.ctx_out)
  );

  // Code RAM
  spt_sch_code u_code (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot         (cur_slot),
      .engine_rd    (slot.code_rd),
      .engine_addr  (slot.code_rd_addr),
      .engine_rvalid(code_rvalid),
      .host_req     (host.code_req),
      .host_write   (host.code_write),
      .host_addr    (host.code_addr),
      .host_wdata   (host.code_wdata),
      .host_inject  (host.code_inject),
      .host_grant   (host.code_grant),
      .host_rvalid  (host.code_rvalid),
      .rdata        (code_rdata),
      .rerr         (code_rerr)
  );

  assign host.code_rdata    = code_rdata;
  assign host.code_rerr     = code_rerr;
  assign slot.code_rd_valid = code_rvalid;
  assign slot.code_rd_data  = code_rdata;
  assign slot.code_rd_err   = code_rerr;

  // Sample stream
  spt_sch_stream u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (take_load),
      .half        (corr_block[0]),
      .primed      (slot.primed),
      .abort       (slot.kill),
      .buf_rd_req  (buf_rd_req),
      .buf_rd_addr (buf_rd_addr),
      .buf_rd_grant(buf_rd_grant),
      .buf_rd_valid(buf_rd_valid),
      .buf_rd_data (buf_rd_data),
      .smp_valid   (slot.smp_valid),
      .smp_ready   (slot.smp_ready),
      .smp_data    (slot.smp_data),
      .smp_offset  (slot.smp_offset)
  );

  // Kill the slot on a code parity error of its own reads. A response to a read
  // issued before the slot ended must not kill the next slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_own1 <= 1'b0;
      code_own2 <= 1'b0;
    end else begin
      code_own1 <= slot.code_rd && in_run && !slot_end;
      code_own2 <= code_own1 && !slot_end;
    end
  end

  assign kill_parity = in_run && code_rvalid && code_rerr && code_own2;
  assign slot_end = in_run && (slot.done || kill_parity);
  assign slot.kill = kill_overrun || kill_parity;

  // Decide the context load of the lowest candidate
  assign sel = lowest(candidates);
  assign need_ctx = running[sel] && !sel_start_due && !sel_stop;
  assign ctx_ready = !need_ctx || (prefetch_valid && (prefetch_slot == sel));
  assign take = !new_block && (candidates != '0) && ctx_ready
      && ((state == ST_SELECT) || (in_run && slot.done && !kill_parity));
  assign take_load = take && (sel_start_due || (running[sel] && !sel_stop && !prefetch_err));
  assign take_parity = take && !sel_start_due && running[sel] && !sel_stop && prefetch_err;

  always_comb begin
    init_ctx         = '0;
    init_ctx.nco     = sel_start_init;
    init_ctx.cfg     = sel_cfg;
    init_ctx.gen     = sel_gen;
    init_ctx.session = sel_start_session;
  end

  assign load_ctx  = sel_start_due ? init_ctx : prefetch_ctx;

  // Apply a matching update, keep one that names a later block
  assign upd_match = sel_upd_valid && (sel_upd_session == load_ctx.session);
  assign upd_apply = take_load && upd_match && (sel_upd_now || sel_upd_late);
  assign upd_keep  = take_load && upd_match && !sel_upd_now && !sel_upd_late;
  assign take_upd  = sel_upd_valid && !upd_keep;

  // Register the load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.load       <= 1'b0;
      slot.pend_valid <= 1'b0;
      slot.upd_valid  <= 1'b0;
      slot.meas_hit   <= 1'b0;
      cur_slot        <= '0;
    end else begin
      slot.load <= take_load;
      if (take_load) begin
        slot.pend_valid <= sel_gen != load_ctx.gen;
        slot.upd_valid  <= upd_apply;
        slot.meas_hit   <= meas_hit_q;
        cur_slot        <= sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_load) begin
      slot.ctx              <= load_ctx;
      slot.channel          <= {ENGINE_ID, sel};
      slot.block_tag        <= corr_block;
      slot.pend_cfg         <= sel_cfg;
      slot.pend_gen         <= sel_gen;
      slot.upd_code_rate    <= sel_upd_code_rate;
      slot.upd_carrier_rate <= sel_upd_carrier_rate;
      slot.upd_code_step    <= sel_upd_code_step;
      slot.meas_offset      <= meas_offset_q;
    end
  end

  // Stop channels on errors and raise their events. A channel with a STOP
  // pending goes idle quietly, because the host has already moved its session
  // on. At an overrun, a START due in this block and not yet loaded counts as a
  // running channel.
  always_comb begin
    evt_set = '0;
    disarm  = '0;
    unstop  = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      evt_set_cause[s]   = CAUSE_PARITY;
      evt_set_session[s] = session[s];
    end

    if (overrun) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        evt_set_cause[s] = CAUSE_OVERRUN;
        if (candidates[s] && start_due[s]) begin
          evt_set[s]         = 1'b1;
          evt_set_session[s] = start_session[s];
          disarm[s]          = 1'b1;
          unstop[s]          = 1'b1;
        end else if (running[s]) begin
          evt_set[s] = !stop_pend[s];
          unstop[s]  = 1'b1;
        end
      end
    end else if (kill_parity) begin
      evt_set[cur_slot] = !stop_pend[cur_slot];
      unstop[cur_slot]  = 1'b1;
    end else if (take_parity) begin
      evt_set[sel] = 1'b1;
    end
  end

  // Step the block and its slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      corr_block   <= '0;
      running      <= '0;
      candidates   <= '0;
      kill_overrun <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) session[s] <= '0;
    end else begin
      kill_overrun <= overrun && in_run && !slot.done && !kill_parity;

      if (new_block) begin
        state      <= ST_BLOCK;
        corr_block <= block.block_tag;
        candidates <= '0;
        if (overrun) running <= '0;
      end else begin
        if (kill_parity) running[cur_slot] <= 1'b0;

        if (take) begin
          candidates[sel] <= 1'b0;
          running[sel]    <= take_load;
          if (sel_start_due) session[sel] <= sel_start_session;
        end

        case (state)
          ST_BLOCK: begin
            // Let overrun events drain before any slot can raise a new one
            if (evt_pend == '0) begin
              candidates <= running | start_due;
              state      <= ST_SELECT;
            end
          end
          ST_SELECT: begin
            if (candidates == '0) state <= ST_IDLE;
            else if (take) state <= take_load ? ST_RUN : ST_SELECT;
          end
          ST_RUN: begin
            if (take) state <= take_load ? ST_RUN : ST_SELECT;
            else if (slot_end) state <= (candidates == '0) ? ST_IDLE : ST_SELECT;
          end
          default: ;
        endcase
      end
    end
  end

  // Latch the block's measurement sample and power reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meas_hit_q <= 1'b0;
    end else if (new_block) begin
      meas_hit_q <= meas.meas_valid
          && (meas.meas_sample[SAMPLE_TAG_W-1:OFFSET_W] == block.block_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (new_block) begin
      meas_offset_q <= meas.meas_sample[OFFSET_W-1:0];
      power_ref     <= block.power_avg;
    end
  end

  // Queue events, one a cycle, lowest slot first
  assign evt_slot = lowest(evt_pend);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_pend       <= '0;
      host.evt_valid <= 1'b0;
    end else begin
      host.evt_valid <= evt_pend != '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (evt_set[s]) evt_pend[s] <= 1'b1;
        else if ((evt_pend != '0) && (evt_slot == SLOT_W'(s))) evt_pend[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (evt_set[s]) begin
        evt_cause[s]   <= evt_set_cause[s];
        evt_session[s] <= evt_set_session[s];
      end
    end
    host.evt.slot    <= evt_slot;
    host.evt.cause   <= evt_cause[evt_slot];
    host.evt.session <= evt_session[evt_slot];
  end

endmodule
