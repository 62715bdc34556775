// Accumulator cell banks against their mutant

module spt_acq_acc_cells_miter
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s1_keep,
    input logic                     s1_add,
    input logic [$clog2(N_MAX)-1:0] s1_cell,
    input logic                     s1_parity,
    input logic [      POWER_W-1:0] s3_power
);

  localparam int unsigned BANKS = 4;

  logic                     started = 1'b0;

  logic                     gold_valid;
  logic [$clog2(N_MAX)-1:0] gold_cell;
  logic [       CELL_W-1:0] gold_value;
  logic                     gold_clipped;
  logic [              1:0] gold_pending;
  logic                     gate_valid;
  logic [$clog2(N_MAX)-1:0] gate_cell;
  logic [       CELL_W-1:0] gate_value;
  logic                     gate_clipped;
  logic [              1:0] gate_pending;
  logic                     same_state;
  logic                     same_banks;

  spt_acq_acc_cells #(
      .N_MAX(N_MAX)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .s1_keep       (s1_keep),
      .s1_add        (s1_add),
      .s1_cell       (s1_cell),
      .s1_parity     (s1_parity),
      .s3_power      (s3_power),
      .r_valid       (gold_valid),
      .r_cell        (gold_cell),
      .r_value       (gold_value),
      .r_clipped     (gold_clipped),
      .pending_parity(gold_pending)
  );

  spt_acq_acc_cells_mutant #(
      .N_MAX(N_MAX)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .s1_keep       (s1_keep),
      .s1_add        (s1_add),
      .s1_cell       (s1_cell),
      .s1_parity     (s1_parity),
      .s3_power      (s3_power),
      .r_valid       (gate_valid),
      .r_cell        (gate_cell),
      .r_value       (gate_value),
      .r_clipped     (gate_clipped),
      .pending_parity(gate_pending)
  );

  // Compare every register but the two forwarded values
  assign same_state = (u_gold.s2_keep_q == u_gate.s2_keep_q)
      && (u_gold.s2_add_q == u_gate.s2_add_q)
      && (u_gold.s2_cell_q == u_gate.s2_cell_q)
      && (u_gold.s2_parity_q == u_gate.s2_parity_q)
      && (u_gold.s2_forward_q == u_gate.s2_forward_q)
      && (u_gold.s3_keep_q == u_gate.s3_keep_q)
      && (u_gold.s3_add_q == u_gate.s3_add_q)
      && (u_gold.s3_cell_q == u_gate.s3_cell_q)
      && (u_gold.s3_parity_q == u_gate.s3_parity_q)
      && (u_gold.s3_forward_q == u_gate.s3_forward_q)
      && (u_gold.s3_follows_q == u_gate.s3_follows_q)
      && (u_gold.s3_ram_value_q == u_gate.s3_ram_value_q)
      && (u_gold.queue_valid_q == u_gate.queue_valid_q)
      && (u_gold.queue_index_q == u_gate.queue_index_q)
      && (u_gold.queue_value_q == u_gate.queue_value_q)
      && (u_gold.queue_parity_q == u_gate.queue_parity_q)
      && (u_gold.r_valid == u_gate.r_valid)
      && (u_gold.r_cell == u_gate.r_cell)
      && (u_gold.r_value == u_gate.r_value)
      && (u_gold.r_clipped == u_gate.r_clipped)
      && (u_gold.r_parity_q == u_gate.r_parity_q);

  // Compare the pins of the RAM boxes
  always_comb begin
    same_banks = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      same_banks &= (u_gold.bank_en[b] == u_gate.bank_en[b])
          && (u_gold.bank_we[b] == u_gate.bank_we[b])
          && (u_gold.bank_addr[b] == u_gate.bank_addr[b])
          && (u_gold.bank_wdata[b] == u_gate.bank_wdata[b]);
    end
  end

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  // Both copies' RAMs answer alike while their pins agree
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      assume (u_gold.bank_rdata[b] == u_gate.bank_rdata[b]);
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same_state);
      assume (!u_gold.s2_forward_q || (u_gold.s2_forward_value_q == u_gate.s2_forward_value_q));
      assume (!u_gold.s3_forward_q || (u_gold.s3_forward_value_q == u_gate.s3_forward_value_q));
    end else begin
      // Check the outputs
      assert (gold_valid == gate_valid);
      assert (gold_cell == gate_cell);
      assert (gold_value == gate_value);
      assert (gold_clipped == gate_clipped);
      assert (gold_pending == gate_pending);

      // Keep the induction closed: a forwarded value differs only while it is not used
      assert (same_state);
      assert (same_banks);
      assert (!u_gold.s2_forward_q || (u_gold.s2_forward_value_q == u_gate.s2_forward_value_q));
      assert (!u_gold.s3_forward_q || (u_gold.s3_forward_value_q == u_gate.s3_forward_value_q));
    end
  end

endmodule
