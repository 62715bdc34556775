// Sample stream against its mutant

module spt_sch_stream_miter
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  half,
    input logic                  primed,
    input logic                  abort,
    input logic                  buf_rd_grant,
    input logic                  buf_rd_valid,
    input logic [BUF_WORD_W-1:0] buf_rd_data,
    input logic                  smp_ready
);

  logic                  started = 1'b0;

  logic                  gold_req;
  logic [BUF_ADDR_W-1:0] gold_addr;
  logic                  gold_valid;
  logic [  SAMPLE_W-1:0] gold_data;
  logic [  OFFSET_W-1:0] gold_offset;
  logic                  gate_req;
  logic [BUF_ADDR_W-1:0] gate_addr;
  logic                  gate_valid;
  logic [  SAMPLE_W-1:0] gate_data;
  logic [  OFFSET_W-1:0] gate_offset;

  spt_sch_stream u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .half        (half),
      .primed      (primed),
      .abort       (abort),
      .buf_rd_req  (gold_req),
      .buf_rd_addr (gold_addr),
      .buf_rd_grant(buf_rd_grant),
      .buf_rd_valid(buf_rd_valid),
      .buf_rd_data (buf_rd_data),
      .smp_valid   (gold_valid),
      .smp_ready   (smp_ready),
      .smp_data    (gold_data),
      .smp_offset  (gold_offset)
  );

  spt_sch_stream_mutant u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .half        (half),
      .primed      (primed),
      .abort       (abort),
      .buf_rd_req  (gate_req),
      .buf_rd_addr (gate_addr),
      .buf_rd_grant(buf_rd_grant),
      .buf_rd_valid(buf_rd_valid),
      .buf_rd_data (buf_rd_data),
      .smp_valid   (gate_valid),
      .smp_ready   (smp_ready),
      .smp_data    (gate_data),
      .smp_offset  (gate_offset)
  );

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold.active == u_gate.active);
      assume (u_gold.primed_seen == u_gate.primed_seen);
      assume (u_gold.half_q == u_gate.half_q);
      assume (u_gold.rd_word == u_gate.rd_word);
      assume (u_gold.fifo == u_gate.fifo);
      assume (u_gold.wr_ptr == u_gate.wr_ptr);
      assume (u_gold.rd_ptr == u_gate.rd_ptr);
      assume (u_gold.count == u_gate.count);
      assume (u_gold.next_offset == u_gate.next_offset);
      assume (u_gold.all_sent == u_gate.all_sent);
      assume (u_gold.smp_valid == u_gate.smp_valid);
      assume (u_gold.smp_data == u_gate.smp_data);
      assume (u_gold.smp_offset == u_gate.smp_offset);
    end
  end

  // Lemmas: every register agrees, and the write pointers differ only while
  // no slot is active, because a slot start clears them before any push
  always_comb begin
    if (started) begin
      assert (u_gold.active == u_gate.active);
      assert (u_gold.primed_seen == u_gate.primed_seen);
      assert (u_gold.half_q == u_gate.half_q);
      assert (u_gold.rd_word == u_gate.rd_word);
      assert (u_gold.fifo == u_gate.fifo);
      assert (u_gold.rd_ptr == u_gate.rd_ptr);
      assert (u_gold.count == u_gate.count);
      assert (u_gold.next_offset == u_gate.next_offset);
      assert (u_gold.all_sent == u_gate.all_sent);
      assert (u_gold.wr_ptr == u_gate.wr_ptr || !u_gold.active);
      assert (gold_req == gate_req);
      assert (gold_addr == gate_addr);
      assert (gold_valid == gate_valid);
      assert (gold_data == gate_data);
      assert (gold_offset == gate_offset);
    end
  end

endmodule
