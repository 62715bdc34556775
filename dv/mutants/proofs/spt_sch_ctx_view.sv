// Context prefetch as the scheduler sees it

module spt_sch_ctx_view
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              target_valid,
    input logic [SLOT_W-1:0] target_slot,
    input logic              target_hold,

    input  logic                   consume,
    input  logic      [SLOT_W-1:0] consume_slot,
    input  logic                   flush,
    output logic                   prefetch_valid,
    output logic      [SLOT_W-1:0] prefetch_slot,
    output chan_ctx_t              prefetch_ctx,
    output logic                   prefetch_err,

    input logic                   wb_en,
    input logic      [SLOT_W-1:0] wb_slot_in,
    input chan_ctx_t              wb_ctx_in
);

  logic [SLOT_W-1:0] slot;

  spt_sch_ctx u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .target_valid  (target_valid),
      .target_slot   (target_slot),
      .target_hold   (target_hold),
      .consume       (consume),
      .consume_slot  (consume_slot),
      .flush         (flush),
      .prefetch_valid(prefetch_valid),
      .prefetch_slot (slot),
      .prefetch_ctx  (prefetch_ctx),
      .prefetch_err  (prefetch_err),
      .wb_en         (wb_en),
      .wb_slot_in    (wb_slot_in),
      .wb_ctx_in     (wb_ctx_in)
  );

  // Show the slot only while it is valid, as spt_sch reads it
  assign prefetch_slot = prefetch_valid ? slot : '0;

endmodule
