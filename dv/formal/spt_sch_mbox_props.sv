// Update mailbox checker

module spt_sch_mbox_props
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       upd_valid,
    input nco_upd_t                   upd,
    input logic     [BLOCK_TAG_W-1:0] corr_block,

    input logic        [   SLOT_W-1:0] sel_slot,
    input logic                        sel_upd_valid,
    input logic        [SESSION_W-1:0] sel_upd_session,
    input logic        [         31:0] sel_upd_code_rate,
    input logic signed [         31:0] sel_upd_carrier_rate,
    input logic signed [         33:0] sel_upd_code_step,
    input logic                        sel_upd_now,
    input logic                        sel_upd_late,

    input logic take,
    input logic take_upd,

    // free choice of the update to follow
    input logic pick
);

  logic                       follow_q;
  nco_upd_t                   followed_q;
  logic                       steady_q;
  logic     [BLOCK_TAG_W-1:0] block_q;
  logic                       seen;
  logic                       taken;
  logic                       replaced;
  logic     [BLOCK_TAG_W-1:0] ahead;
  logic                       held_ok;
  logic                       flags_ok;

  // Follow one update from its write until the scheduler takes it or a later one replaces it
  assign seen = follow_q && (sel_slot == followed_q.slot);
  assign taken = seen && take && take_upd;
  assign replaced = follow_q && upd_valid && (upd.slot == followed_q.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
    end else if (upd_valid && pick && (!follow_q || replaced || taken)) begin
      follow_q <= 1'b1;
    end else if (replaced || taken) begin
      follow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid && pick && (!follow_q || replaced || taken)) begin
      followed_q <= upd;
    end
  end

  // The block must have stood for a cycle before the flags count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steady_q <= 1'b0;
    end else begin
      steady_q <= 1'b1;
    end
    block_q <= corr_block;
  end

  // Block serial numbers: a is before b when a - b is negative
  assign ahead = followed_q.apply_block - corr_block;

  assign held_ok = sel_upd_valid && (sel_upd_session == followed_q.session)
                && (sel_upd_code_rate == followed_q.code_rate)
                && (sel_upd_carrier_rate == followed_q.carrier_rate)
                && (sel_upd_code_step == followed_q.code_step);
  assign flags_ok = (sel_upd_now == (ahead == '0)) && (sel_upd_late == ahead[BLOCK_TAG_W-1]);

`ifdef FORMAL
  // The scheduler takes a slot only with the block steady
  m_steady :
  assume property (@(posedge clk) !rst_n || !take || (steady_q && (block_q == corr_block)));

  // A followed update stays in its slot's mailbox, as written
  a_held :
  assert property (@(posedge clk) !rst_n || !seen || held_ok);

  // Its block flags are right whenever the slot can be taken
  a_flags :
  assert property (@(posedge clk) !rst_n || !seen || !steady_q || (block_q != corr_block)
                             || flags_ok);
`else
  int unsigned checks = 0;
  int unsigned taken_count = 0;
  int unsigned now_count = 0;

  // Count what was checked
  always @(posedge clk) begin
    if (rst_n && seen && take) begin
      checks <= checks + 1;
      if (take_upd) taken_count <= taken_count + 1;
      if (sel_upd_now) now_count <= now_count + 1;
    end
  end

  m_steady :
  assume property (@(posedge clk) disable iff (!rst_n)
      take |-> steady_q && (block_q == corr_block));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> held_ok);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen && steady_q && (block_q == corr_block) |-> flags_ok);
`endif

endmodule
