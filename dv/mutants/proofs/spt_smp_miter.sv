// Sample intake against its mutant

module spt_smp_miter
  import spt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,
    input logic       intake_en,
    input logic       count_wr_lo,
    input logic       count_wr_hi,
    input logic [31:0] count_wdata
);

  logic started = 1'b0;

  spt_block_if gold_block (.clk(clk), .rst_n(rst_n));
  spt_block_if gate_block (.clk(clk), .rst_n(rst_n));
  spt_ctl_if gold_ctl (.clk(clk), .rst_n(rst_n));
  spt_ctl_if gate_ctl (.clk(clk), .rst_n(rst_n));

  // Drive both copies alike
  assign gold_ctl.intake_en   = intake_en;
  assign gold_ctl.count_wr_lo = count_wr_lo;
  assign gold_ctl.count_wr_hi = count_wr_hi;
  assign gold_ctl.count_wdata = count_wdata;
  assign gate_ctl.intake_en   = intake_en;
  assign gate_ctl.count_wr_lo = count_wr_lo;
  assign gate_ctl.count_wr_hi = count_wr_hi;
  assign gate_ctl.count_wdata = count_wdata;

  spt_smp u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_i    (sample_i),
      .sample_q    (sample_q),
      .block       (gold_block),
      .ctl         (gold_ctl)
  );

  spt_smp_mutant u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_i    (sample_i),
      .sample_q    (sample_q),
      .block       (gate_block),
      .ctl         (gate_ctl)
  );

  logic                power_apart;
  logic [OFFSET_W-1:0] offset;

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold.count_q == u_gate.count_q);
      assume (u_gold.pack_q == u_gate.pack_q);
      assume (u_gold.wr_en_q == u_gate.wr_en_q);
      assume (u_gold.wr_addr_q == u_gate.wr_addr_q);
      assume (u_gold.wr_data_q == u_gate.wr_data_q);
      assume (u_gold.taken_q == u_gate.taken_q);
      assume (u_gold.block_start_q == u_gate.block_start_q);
      assume (u_gold.block_end_q == u_gate.block_end_q);
      assume (u_gold.in_phase_q == u_gate.in_phase_q);
      assume (u_gold.quadrature_q == u_gate.quadrature_q);
      assume (u_gold.block_power_q == u_gate.block_power_q);
      assume (u_gold.sum_done_q == u_gate.sum_done_q);
      assume (u_gold.first_block_q == u_gate.first_block_q);
      assume (u_gold.power_avg_q == u_gate.power_avg_q);
      assume (u_gold.power_ceil_q == u_gate.power_ceil_q);
      assume (u_gold.power_keep_q == u_gate.power_keep_q);
      assume (u_gold.ready_q == u_gate.ready_q);
      assume (u_gold.tag_q == u_gate.tag_q);
    end
  end

  // Lemmas: every other register agrees, and the block sums differ only until
  // the first sample after reset overwrites them
  assign power_apart = u_gold.block_power_q != u_gate.block_power_q;
  assign offset      = u_gold.count_q[OFFSET_W-1:0];

  always_comb begin
    if (started) begin
      assert (u_gold.count_q == u_gate.count_q);
      assert (u_gold.pack_q == u_gate.pack_q);
      assert (u_gold.wr_en_q == u_gate.wr_en_q);
      assert (u_gold.wr_addr_q == u_gate.wr_addr_q);
      assert (u_gold.wr_data_q == u_gate.wr_data_q);
      assert (u_gold.taken_q == u_gate.taken_q);
      assert (u_gold.block_start_q == u_gate.block_start_q);
      assert (u_gold.block_end_q == u_gate.block_end_q);
      assert (u_gold.in_phase_q == u_gate.in_phase_q);
      assert (u_gold.quadrature_q == u_gate.quadrature_q);
      assert (u_gold.sum_done_q == u_gate.sum_done_q);
      assert (u_gold.first_block_q == u_gate.first_block_q);
      assert (u_gold.power_avg_q == u_gate.power_avg_q);
      assert (u_gold.power_ceil_q == u_gate.power_ceil_q);
      assert (u_gold.power_keep_q == u_gate.power_keep_q);
      assert (u_gold.ready_q == u_gate.ready_q);
      assert (u_gold.tag_q == u_gate.tag_q);
      assert (!power_apart || (!u_gold.sum_done_q && !u_gold.block_end_q));
      assert (!power_apart || (u_gold.taken_q ? (u_gold.block_start_q && offset == 1) : (offset == 0)));
    end
  end

  // Compare every output, write address and data while written
  always_comb begin
    if (started) begin
      assert (gold_ctl.sample_count == gate_ctl.sample_count);
      assert (gold_block.wr_en == gate_block.wr_en);
      assert (!gold_block.wr_en || (gold_block.wr_addr == gate_block.wr_addr));
      assert (!gold_block.wr_en || (gold_block.wr_data == gate_block.wr_data));
      assert (gold_block.block_ready == gate_block.block_ready);
      assert (gold_block.block_tag == gate_block.block_tag);
      assert (gold_block.power_avg == gate_block.power_avg);
    end
  end

endmodule
