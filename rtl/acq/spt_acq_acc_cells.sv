// Accumulator cell banks

module spt_acq_acc_cells
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic clk,
    input logic rst_n,

    // Lag entering the read stage
    input logic                     s1_keep,
    input logic                     s1_add,
    input logic [$clog2(N_MAX)-1:0] s1_cell,
    input logic                     s1_parity,

    // Power of the same lag, three cycles later
    input logic [POWER_W-1:0] s3_power,

    // Result of every kept lag
    output logic                     r_valid,
    output logic [$clog2(N_MAX)-1:0] r_cell,
    output logic [       CELL_W-1:0] r_value,
    output logic                     r_clipped,

    // Writes still waiting, by frame parity
    output logic [1:0] pending_parity
);

  localparam int unsigned CELL_IDX_W = $clog2(N_MAX);
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_DEPTH = N_MAX / BANKS;
  localparam int unsigned BANK_ADDR_W = CELL_IDX_W - BANK_W;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam logic [CELL_W-1:0] CELL_LIMIT = '1;

  // Stage registers
  logic                                                    s2_keep_q;
  logic                                                    s2_add_q;
  logic [ CELL_IDX_W-1:0]                                  s2_cell_q;
  logic                                                    s2_parity_q;
  logic                                                    s2_forward_q;
  logic [     CELL_W-1:0]                                  s2_forward_value_q;
  logic                                                    s3_keep_q;
  logic                                                    s3_add_q;
  logic [ CELL_IDX_W-1:0]                                  s3_cell_q;
  logic                                                    s3_parity_q;
  logic                                                    s3_forward_q;
  logic [     CELL_W-1:0]                                  s3_forward_value_q;
  logic                                                    s3_follows_q;
  logic [     CELL_W-1:0]                                  s3_ram_value_q;

  // Write queues and RAM ports
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0]                 queue_valid_q;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0][CELL_IDX_W-1:0] queue_index_q;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0][    CELL_W-1:0] queue_value_q;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0]                 queue_parity_q;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0]                 queue_valid_next;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0][CELL_IDX_W-1:0] queue_index_next;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0][    CELL_W-1:0] queue_value_next;
  logic [      BANKS-1:0][QUEUE_DEPTH-1:0]                 queue_parity_next;
  logic [      BANKS-1:0]                                  bank_read;
  logic [      BANKS-1:0]                                  bank_pop;
  logic [      BANKS-1:0]                                  bank_direct;
  logic [      BANKS-1:0]                                  bank_push;
  logic [      BANKS-1:0]                                  bank_en;
  logic [      BANKS-1:0]                                  bank_we;
  logic [BANK_ADDR_W-1:0]                                  bank_addr          [BANKS];
  logic [     CELL_W-1:0]                                  bank_wdata         [BANKS];
  logic [     CELL_W-1:0]                                  bank_rdata         [BANKS];
  logic [     BANK_W-1:0]                                  r_bank;
  logic                                                    r_parity_q;

  // Forwarding and the add
  logic                                                    s1_read;
  logic                                                    s1_hit;
  logic [     CELL_W-1:0]                                  s1_hit_value;
  logic                                                    s2_hit;
  logic [     CELL_W-1:0]                                  old_value;
  logic [       CELL_W:0]                                  sum;
  logic                                                    clipped;
  logic [     CELL_W-1:0]                                  new_value;

  assign s1_read = s1_keep && s1_add;
  assign r_bank  = r_cell[BANK_W-1:0];

  // Find a pending write of the cell being read, newest first
  always_comb begin
    s1_hit = 1'b0;
    s1_hit_value = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (queue_valid_q[b][k] && (queue_index_q[b][k] == s1_cell)) begin
          s1_hit = 1'b1;
          s1_hit_value = queue_value_q[b][k];
        end
      end
    end
    if (r_valid && (r_cell == s1_cell)) begin
      s1_hit = 1'b1;
      s1_hit_value = r_value;
    end
  end

  assign s2_hit = r_valid && (r_cell == s2_cell_q);

  // Carry the lag to the add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_keep_q <= 1'b0;
      s3_keep_q <= 1'b0;
    end else begin
      s2_keep_q <= s1_keep;
      s3_keep_q <= s2_keep_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_add_q <= s1_add;
    s2_cell_q <= s1_cell;
    s2_parity_q <= s1_parity;
    s2_forward_q <= s1_read && s1_hit;
    s2_forward_value_q <= s1_hit_value;

    s3_add_q <= s2_add_q;
    s3_cell_q <= s2_cell_q;
    s3_parity_q <= s2_parity_q;
    s3_forward_q <= s2_forward_q || s2_hit;
    s3_forward_value_q <= s2_hit ? r_value : s2_forward_value_q;
    s3_follows_q <= s3_keep_q && (s3_cell_q == s2_cell_q);
    s3_ram_value_q <= bank_rdata[s2_cell_q[BANK_W-1:0]];
  end

  // Add the power, holding the cell at its limit
  always_comb begin
    if (s3_follows_q && r_valid) begin
      old_value = r_value;
    end else if (s3_forward_q) begin
      old_value = s3_forward_value_q;
    end else begin
      old_value = s3_ram_value_q;
    end
    sum = {1'b0, old_value} + {1'b0, s3_power};
    clipped = s3_add_q && sum[CELL_W];
    if (!s3_add_q) begin
      new_value = s3_power;
    end else if (sum[CELL_W]) begin
      new_value = CELL_LIMIT;
    end else begin
      new_value = sum[CELL_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= s3_keep_q;
    end
  end

  always_ff @(posedge clk) begin
    r_cell     <= s3_cell_q;
    r_value    <= new_value;
    r_clipped  <= clipped;
    r_parity_q <= s3_parity_q;
  end

  // Give reads the port, then queued writes, then the new result
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = s1_read && (s1_cell[BANK_W-1:0] == BANK_W'(b));
      bank_pop[b] = !bank_read[b] && queue_valid_q[b][0];
      bank_direct[b] = !bank_read[b] && !queue_valid_q[b][0] && r_valid && (r_bank == BANK_W'(b));
      bank_push[b] = r_valid && (r_bank == BANK_W'(b)) && !bank_direct[b];
      bank_en[b] = bank_read[b] || bank_pop[b] || bank_direct[b];
      bank_we[b] = bank_pop[b] || bank_direct[b];
      if (bank_read[b]) begin
        bank_addr[b] = s1_cell[CELL_IDX_W-1:BANK_W];
      end else if (bank_pop[b]) begin
        bank_addr[b] = queue_index_q[b][0][CELL_IDX_W-1:BANK_W];
      end else begin
        bank_addr[b] = r_cell[CELL_IDX_W-1:BANK_W];
      end
      bank_wdata[b] = bank_pop[b] ? queue_value_q[b][0] : r_value;
    end
  end

  // Shift out the written entry, then append the new one
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (!bank_pop[b]) begin
          queue_valid_next[b][k]  = queue_valid_q[b][k];
          queue_index_next[b][k]  = queue_index_q[b][k];
          queue_value_next[b][k]  = queue_value_q[b][k];
          queue_parity_next[b][k] = queue_parity_q[b][k];
        end else if (k + 1 < QUEUE_DEPTH) begin
          queue_valid_next[b][k]  = queue_valid_q[b][k+1];
          queue_index_next[b][k]  = queue_index_q[b][k+1];
          queue_value_next[b][k]  = queue_value_q[b][k+1];
          queue_parity_next[b][k] = queue_parity_q[b][k+1];
        end else begin
          queue_valid_next[b][k]  = 1'b0;
          queue_index_next[b][k]  = queue_index_q[b][k];
          queue_value_next[b][k]  = queue_value_q[b][k];
          queue_parity_next[b][k] = queue_parity_q[b][k];
        end
      end
      for (int k = QUEUE_DEPTH - 1; k >= 0; k--) begin
        if (bank_push[b] && !queue_valid_next[b][k]
            && ((k == 0) || queue_valid_next[b][(k>0)?k-1:0])) begin
          queue_valid_next[b][k]  = 1'b1;
          queue_index_next[b][k]  = r_cell;
          queue_value_next[b][k]  = r_value;
          queue_parity_next[b][k] = r_parity_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    queue_index_q  <= queue_index_next;
    queue_value_q  <= queue_value_next;
    queue_parity_q <= queue_parity_next;
  end

  // Note the frames that still have writes queued
  always_comb begin
    pending_parity = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (queue_valid_q[b][k]) begin
          pending_parity[queue_parity_q[b][k]] = 1'b1;
        end
      end
    end
  end

  // Cell banks, cell c in bank c mod 4
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    spt_ram_sp #(
        .WIDTH(CELL_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

endmodule
