// Engine scheduler checker

module spt_sch_chk
  import spt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX     = 0,
    parameter bit          SECONDARY_ENABLE = 1'b1,
    parameter int unsigned CTX_WORD_W       = 2,
    parameter int unsigned CTX_WORDS        = 3,
    parameter int unsigned CTX_ADDR_W       = SLOT_W + CTX_WORD_W
) (
    input logic clk,
    input logic rst_n,

    // block hand-over
    input logic                   block_ready,
    input logic [BLOCK_TAG_W-1:0] block_tag,

    // slot interface
    input logic                             load,
    input chan_ctx_t                        ctx,
    input logic      [       CHANNEL_W-1:0] channel,
    input logic      [     BLOCK_TAG_W-1:0] slot_block_tag,
    input logic                             pend_valid,
    input logic      [           GEN_W-1:0] pend_gen,
    input logic                             primed,
    input logic                             smp_valid,
    input logic                             smp_ready,
    input logic      [        SAMPLE_W-1:0] smp_data,
    input logic      [        OFFSET_W-1:0] smp_offset,
    input logic                             kill,
    input logic                             done,
    input chan_ctx_t                        ctx_out,
    input logic                             code_rd,
    input logic      [CODE_WORD_ADDR_W-1:0] code_rd_addr,
    input logic                             code_rd_valid,

    // host port
    input logic   code_req,
    input logic   code_write,
    input logic   code_grant,
    input logic   code_rvalid,
    input logic   evt_valid,
    input cause_e evt_cause,

    // dump stream
    input logic      dump_valid,
    input logic      dump_ready,
    input dump_rec_t dump_rec,

    // scheduler state
    input logic                           sch_idle,
    input logic [CHANNELS_PER_ENGINE-1:0] running,
    input logic                           take,
    input logic                           take_load,
    input logic                           sel_start_due,
    input logic                           sel_stop,
    input logic                           upd_apply,
    input logic                           sel_upd_now,
    input logic                           sel_upd_late,
    input logic                           sel_upd_valid,
    input logic [        BLOCK_TAG_W-1:0] sel_upd_apply,
    input logic [        BLOCK_TAG_W-1:0] corr_block,
    input logic [          SESSION_W-1:0] sel_upd_session,
    input logic [          SESSION_W-1:0] load_session,

    // context RAM port and write-back register
    input logic                  ctx_ram_en,
    input logic                  ctx_ram_we,
    input logic [CTX_ADDR_W-1:0] ctx_ram_addr,
    input logic                  wb_busy,
    input logic [    SLOT_W-1:0] wb_slot
);

  localparam int unsigned NUM_SLOTS = CHANNELS_PER_ENGINE;
  localparam int unsigned PRIME_LIMIT = 16;
  localparam int unsigned DRAIN_LIMIT = 8;
  localparam int unsigned SLOT_BUDGET = 528;
  localparam int unsigned CODE_LIMIT = SECONDARY_ENABLE ? SEC_BASE_WORD + SEC_WORDS : CODE_WORDS;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);

  // slot in the datapath
  logic                          slot_busy;
  logic                          slot_primed;
  logic                          slot_drained;
  logic        [     SLOT_W-1:0] busy_slot;
  logic        [     OFFSET_W:0] next_offset;
  int unsigned                   slot_cycles;
  int unsigned                   prime_cycles;
  int unsigned                   drain_cycles;
  logic                          smp_take;
  logic                          load_start;

  // per-slot bookkeeping over one block
  logic        [BLOCK_TAG_W-1:0] last_block;
  int unsigned                   loads        [NUM_SLOTS];
  int unsigned                   samples      [NUM_SLOTS];
  chan_ctx_t                     shadow       [NUM_SLOTS];
  logic        [BLOCK_TAG_W-1:0] dump_block   [NUM_SLOTS];
  logic        [  NUM_SLOTS-1:0] dump_seen;
  logic                          sch_idle_q;
  logic        [  NUM_SLOTS-1:0] wb_pending;
  logic                          wb_busy_q;

  assign smp_take = smp_valid && smp_ready;

  // Follow the slot through the datapath
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy    <= 1'b0;
      slot_primed  <= 1'b0;
      slot_drained <= 1'b0;
      busy_slot    <= '0;
      next_offset  <= '0;
      slot_cycles  <= 0;
      prime_cycles <= 0;
      drain_cycles <= 0;
      load_start   <= 1'b0;
    end else begin
      slot_cycles  <= slot_cycles + 1;
      prime_cycles <= prime_cycles + 1;
      drain_cycles <= drain_cycles + 1;
      if (take) load_start <= sel_start_due;
      if (load) begin
        slot_busy    <= 1'b1;
        slot_primed  <= 1'b0;
        slot_drained <= 1'b0;
        busy_slot    <= channel[SLOT_W-1:0];
        next_offset  <= '0;
        slot_cycles  <= 1;
        prime_cycles <= 1;
      end else if (kill || done) begin
        slot_busy <= 1'b0;
      end else begin
        if (primed) slot_primed <= 1'b1;
        if (smp_take) next_offset <= next_offset + 1'b1;
        if (smp_take && (smp_offset == LAST_OFFSET)) begin
          slot_drained <= 1'b1;
          drain_cycles <= 1;
        end
      end
    end
  end

  // Count loads and samples of every slot in the block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_block <= '0;
      sch_idle_q <= 1'b1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        loads[s]   <= 0;
        samples[s] <= 0;
      end
    end else begin
      sch_idle_q <= sch_idle;
      if (block_ready) begin
        last_block <= block_tag;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          loads[s]   <= 0;
          samples[s] <= 0;
        end
      end else begin
        if (load) loads[channel[SLOT_W-1:0]] <= loads[channel[SLOT_W-1:0]] + 1;
        if (smp_take && slot_busy) samples[busy_slot] <= samples[busy_slot] + 1;
      end
    end
  end

  // Mark a context as pending from its load to the end of its write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pending <= '0;
      wb_busy_q  <= 1'b0;
    end else begin
      wb_busy_q <= wb_busy;
      if (wb_busy_q && !wb_busy) wb_pending[wb_slot] <= 1'b0;
      if (kill && slot_busy) wb_pending[busy_slot] <= 1'b0;
      if (load) wb_pending[channel[SLOT_W-1:0]] <= 1'b1;
    end
  end

  // Keep the last context of every slot and its last dump block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_seen <= '0;
    end else begin
      if (dump_valid && dump_ready && (dump_rec.kind == REC_DUMP)) begin
        dump_seen[dump_rec.channel[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done && slot_busy && !kill) shadow[busy_slot] <= ctx_out;
    if (dump_valid && dump_ready && (dump_rec.kind == REC_DUMP)) begin
      dump_block[dump_rec.channel[SLOT_W-1:0]] <= dump_rec.sample[SAMPLE_TAG_W-1:OFFSET_W];
    end
  end

  // Slot sequencing
  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !slot_busy || done || kill);
  a_load_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> channel[CHANNEL_W-1:SLOT_W] == (CHANNEL_W - SLOT_W)'(ENGINE_INDEX));
  a_load_block :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> slot_block_tag == last_block);
  a_one_load_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> loads[channel[SLOT_W-1:0]] == 0);
  a_primed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy && !slot_primed |-> prime_cycles <= PRIME_LIMIT);
  a_primed_once :
  assert property (@(posedge clk) disable iff (!rst_n) primed |-> slot_busy && !slot_primed);
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy && slot_drained |-> drain_cycles <= DRAIN_LIMIT);
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> slot_busy && slot_drained);
  a_kill_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) kill |-> slot_busy);
  a_slot_budget :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy |-> slot_cycles < SLOT_BUDGET);

  // Sample stream
  a_smp_after_primed :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> slot_busy && slot_primed);
  a_smp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_valid |-> !next_offset[OFFSET_W] && (smp_offset == next_offset[OFFSET_W-1:0]));
  a_smp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_valid && !smp_ready && !kill |=> smp_valid && $stable(
      smp_offset
  ) && $stable(
      smp_data
  ));
  a_smp_first :
  assert property (@(posedge clk) disable iff (!rst_n) primed |-> ##[1:2] (smp_valid || kill));
  a_smp_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_take && (smp_offset != LAST_OFFSET) && !kill |=> smp_valid || kill);
  a_every_sample_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !kill |-> samples[busy_slot] == BLOCK_SAMPLES);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_running_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        sch_idle && !sch_idle_q && running[s] |-> loads[s] == 1 && samples[s] == BLOCK_SAMPLES);
  end

  // Code RAM
  a_code_addr :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd |-> 32'(code_rd_addr) < CODE_LIMIT);
  a_code_latency :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd |-> ##CODE_RD_LATENCY code_rd_valid);
  a_code_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd_valid |-> $past(
      code_rd, CODE_RD_LATENCY
  ));
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) code_grant |-> code_req && !code_rd);
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) code_req && !code_grant |=> code_req);
  // The engine registers the request first, so a grant comes a cycle after the request at the earliest
  a_grant_first :
  assert property (@(posedge clk) disable iff (!rst_n) code_req && !$past(
      code_req
  ) |-> !code_grant);
  a_grant_live :
  assert property (@(posedge clk) disable iff (!rst_n) code_req && $past(
      code_req && !code_grant
  ) && !code_rd |-> code_grant);
  a_host_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_grant && !code_write |-> ##CODE_RD_LATENCY code_rvalid);
  a_host_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) code_rvalid |-> $past(
      code_grant && !code_write, CODE_RD_LATENCY
  ));

  // Mailboxes at the context load
  a_upd_session :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_apply |-> sel_upd_session == load_session);
  a_upd_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) upd_apply |-> sel_upd_now);
  // The registered flags of the update agree with its block wherever a slot is taken
  a_upd_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && sel_upd_valid |-> (sel_upd_now == (sel_upd_apply == corr_block))
            && (sel_upd_late == block_before(
      sel_upd_apply, corr_block
  )));
  a_stop_no_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && sel_stop && !sel_start_due |-> !take_load);
  a_pend_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> pend_valid == (pend_gen != ctx.gen));
  a_start_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && load_start |-> ctx.nsamp == '0 && ctx.corr_count == '0 && !ctx.boundary);

  // Context prefetch and write-back
  a_ctx_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_ram_en |-> 32'(ctx_ram_addr[CTX_WORD_W-1:0]) < CTX_WORDS);
  a_no_read_pending_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_ram_en && !ctx_ram_we |-> !wb_pending[ctx_ram_addr[CTX_ADDR_W-1:CTX_WORD_W]]);
  a_ctx_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && !load_start |-> ctx == shadow[channel[SLOT_W-1:0]]);

  // Dumps and events
  a_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && !dump_ready |=> dump_valid && $stable(
      dump_rec
  ));
  a_dump_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid |-> dump_rec.channel[CHANNEL_W-1:SLOT_W] == (CHANNEL_W - SLOT_W)'(ENGINE_INDEX));
  a_one_dump_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && dump_ready && (dump_rec.kind == REC_DUMP) && dump_seen[dump_rec.channel[SLOT_W-1:0]]
      |-> dump_block[dump_rec.channel[SLOT_W-1:0]] != dump_rec.sample[SAMPLE_TAG_W-1:OFFSET_W]);
  a_evt_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt_cause inside {CAUSE_PARITY, CAUSE_OVERRUN});

endmodule
