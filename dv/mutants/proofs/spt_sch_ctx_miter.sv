// Context prefetch against its mutant

module spt_sch_ctx_miter
  import spt_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              target_valid,
    input logic [SLOT_W-1:0] target_slot,
    input logic              target_hold,
    input logic              consume,
    input logic [SLOT_W-1:0] consume_slot,
    input logic              flush,
    input logic              wb_en,
    input logic [SLOT_W-1:0] wb_slot_in,
    input chan_ctx_t         wb_ctx_in
);

  localparam int unsigned MACRO_DEPTH = 64;

  logic started = 1'b0;

  logic              gold_valid;
  logic [SLOT_W-1:0] gold_slot;
  chan_ctx_t         gold_ctx;
  logic              gold_err;
  logic              gate_valid;
  logic [SLOT_W-1:0] gate_slot;
  chan_ctx_t         gate_ctx;
  logic              gate_err;
  logic              slot_apart;

  spt_sch_ctx u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .target_valid  (target_valid),
      .target_slot   (target_slot),
      .target_hold   (target_hold),
      .consume       (consume),
      .consume_slot  (consume_slot),
      .flush         (flush),
      .prefetch_valid(gold_valid),
      .prefetch_slot (gold_slot),
      .prefetch_ctx  (gold_ctx),
      .prefetch_err  (gold_err),
      .wb_en         (wb_en),
      .wb_slot_in    (wb_slot_in),
      .wb_ctx_in     (wb_ctx_in)
  );

  spt_sch_ctx_mutant u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .target_valid  (target_valid),
      .target_slot   (target_slot),
      .target_hold   (target_hold),
      .consume       (consume),
      .consume_slot  (consume_slot),
      .flush         (flush),
      .prefetch_valid(gate_valid),
      .prefetch_slot (gate_slot),
      .prefetch_ctx  (gate_ctx),
      .prefetch_err  (gate_err),
      .wb_en         (wb_en),
      .wb_slot_in    (wb_slot_in),
      .wb_ctx_in     (wb_ctx_in)
  );

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold.wb_valid == u_gate.wb_valid);
      assume (u_gold.wb_busy == u_gate.wb_busy);
      assume (u_gold.wb_word == u_gate.wb_word);
      assume (u_gold.wb_slot == u_gate.wb_slot);
      assume (u_gold.wb_ctx == u_gate.wb_ctx);
      assume (u_gold.rd_busy == u_gate.rd_busy);
      assume (u_gold.rd_word == u_gate.rd_word);
      assume (u_gold.rd_cancel == u_gate.rd_cancel);
      assume (u_gold.capture == u_gate.capture);
      assume (u_gold.capture_last == u_gate.capture_last);
      assume (u_gold.prefetch_valid == u_gate.prefetch_valid);
      assume (u_gold.prefetch_err == u_gate.prefetch_err);
      assume (u_gold.prefetch_shift == u_gate.prefetch_shift);
      assume (u_gold.ram_rdata == u_gate.ram_rdata);
      assume (u_gold.prefetch_slot == u_gate.prefetch_slot);
      for (int a = 0; a < MACRO_DEPTH; a++) begin
        assume (u_gold.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[a] == u_gate.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[a]);
      end
    end
  end

  // Lemmas: every other register and the context macro agree, and the slots
  // differ only while no prefetch has started since reset
  assign slot_apart = u_gold.prefetch_slot != u_gate.prefetch_slot;

  always_comb begin
    if (started) begin
      assert (u_gold.wb_valid == u_gate.wb_valid);
      assert (u_gold.wb_busy == u_gate.wb_busy);
      assert (u_gold.wb_word == u_gate.wb_word);
      assert (u_gold.wb_slot == u_gate.wb_slot);
      assert (u_gold.wb_ctx == u_gate.wb_ctx);
      assert (u_gold.rd_busy == u_gate.rd_busy);
      assert (u_gold.rd_word == u_gate.rd_word);
      assert (u_gold.rd_cancel == u_gate.rd_cancel);
      assert (u_gold.capture == u_gate.capture);
      assert (u_gold.capture_last == u_gate.capture_last);
      assert (u_gold.prefetch_valid == u_gate.prefetch_valid);
      assert (u_gold.prefetch_err == u_gate.prefetch_err);
      assert (u_gold.prefetch_shift == u_gate.prefetch_shift);
      assert (u_gold.ram_rdata == u_gate.ram_rdata);
      for (int a = 0; a < MACRO_DEPTH; a++) begin
        assert (u_gold.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[a] == u_gate.u_ram.g_macros.g_row[0].g_col[0].g_m.u_macro.mem[a]);
      end
      assert (!slot_apart || (!u_gold.prefetch_valid && !u_gold.rd_busy && !u_gold.capture
                              && !u_gold.capture_last));
    end
  end

  // Compare every output
  // spt_sch reads prefetch_slot only together with prefetch_valid, so the slot is
  // compared only while it is valid.
  always_comb begin
    if (started) begin
      assert (gold_valid == gate_valid);
      assert (gold_err == gate_err);
      assert (gold_ctx == gate_ctx);
      assert (!gold_valid || (gold_slot == gate_slot));
    end
  end

endmodule
