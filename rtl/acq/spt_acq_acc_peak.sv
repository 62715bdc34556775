// Peak search over the final cells of a bin

module spt_acq_acc_peak
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic clk,
    input logic rst_n,

    // Search settings, constant over a job
    input logic [LOG_N_W-1:0] log_n,
    input logic [ EXCL_W-1:0] excl,
    input logic [  THR_W-1:0] thr,

    // Final cells in circular order, position 0 first
    input logic                     cell_valid,
    input logic                     cell_first,
    input logic [$clog2(N_MAX)-1:0] cell_pos,
    input logic [$clog2(N_MAX)-1:0] cell_index,
    input logic [       CELL_W-1:0] cell_value,

    // The stream has ended, from the cycle after its last cell
    input logic finish,

    output logic                    result_valid,
    output logic [      CELL_W-1:0] max_value,
    output logic [CELL_INDEX_W-1:0] max_index,
    output logic [      CELL_W-1:0] left,
    output logic [      CELL_W-1:0] right,
    output logic [      CELL_W-1:0] second_value,
    output logic [CELL_INDEX_W-1:0] second_index,
    output logic [      CELL_W-1:0] mean,
    output logic                    detected
);

  localparam int unsigned CELL_IDX_W = $clog2(N_MAX);
  localparam int unsigned COUNT_W = CELL_IDX_W + 1;
  localparam int unsigned KEY_W = CELL_W + CELL_IDX_W;
  localparam int unsigned HEAD_DEPTH = 256;
  localparam int unsigned HEAD_ADDR_W = 8;
  localparam int unsigned DELAY_DEPTH = 128;
  localparam int unsigned DELAY_ADDR_W = 7;
  localparam int unsigned SUM_LOW_W = 32;
  localparam int unsigned SUM_HIGH_W = CELL_SUM_W - SUM_LOW_W;
  localparam int unsigned PRODUCT_W = THR_W + CELL_W;
  localparam int unsigned HALF_W = CELL_W / 2;
  localparam int unsigned FINISH_STAGES = 6;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PIECES = CELL_W / BYTE_W;
  localparam int unsigned THR_BYTES = THR_W / BYTE_W;
  localparam int unsigned PIECE_W = 2 * BYTE_W;
  localparam int unsigned PAIR_W = 2 * HALF_W;

  // A value and its cell, ordered so that the larger key wins a tie by the lower cell
  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] key;
  } key_t;

  function automatic key_t make_key(input logic present, input logic [CELL_W-1:0] value,
                                    input logic [CELL_IDX_W-1:0] index);
    return {present, value, ~index};
  endfunction

  function automatic key_t best(input key_t a, input key_t b);
    if (!a.valid || (b.valid && (b.key > a.key))) begin
      return b;
    end
    return a;
  endfunction

  // Product of two mean bytes and two threshold bytes from their four byte products
  function automatic logic [PAIR_W-1:0] join_pieces(
      input logic [PIECE_W-1:0] low_low, input logic [PIECE_W-1:0] low_high,
      input logic [PIECE_W-1:0] high_low, input logic [PIECE_W-1:0] high_high);
    return PAIR_W'(low_low) + (PAIR_W'(low_high) << BYTE_W) + (PAIR_W'(high_low) << BYTE_W)
         + (PAIR_W'(high_high) << (2 * BYTE_W));
  endfunction

  // Job constants
  logic [      COUNT_W-1:0] n_cells;
  logic [   CELL_IDX_W-1:0] mask;
  logic [      COUNT_W-1:0] pos_ext;
  logic [      COUNT_W-1:0] tail_start;
  logic [      COUNT_W-1:0] far_limit;
  logic [      COUNT_W-1:0] excl_ext;
  logic [      COUNT_W-1:0] excl_twice;
  logic                     write_late;

  // Running state
  logic [        KEY_W-1:0] max_q;
  logic                     max_tail_q;
  logic [   CELL_IDX_W-1:0] max_pos_q;
  logic [      COUNT_W-1:0] distance_q;
  key_t                     behind_q;
  key_t                     ahead_q;
  key_t                     prefix_q;
  key_t                     middle_q;
  logic [       CELL_W-1:0] first_value_q;
  logic [       CELL_W-1:0] prev_value_q;
  logic [       CELL_W-1:0] left_q;
  logic [       CELL_W-1:0] right_q;
  logic                     right_due_q;
  logic [    SUM_LOW_W-1:0] sum_low_q;
  logic                     sum_carry_q;
  logic [   SUM_HIGH_W-1:0] sum_high_q;

  // Delay line and head buffer
  logic                     late_valid_q;
  logic [   DELAY_ADDR_W:0] late_pos_q;
  logic [       CELL_W-1:0] late_value_q;
  logic                     delay_write;
  logic [   DELAY_ADDR_W:0] delay_write_pos;
  logic [       CELL_W-1:0] delay_write_value;
  logic                     delay_read;
  logic [   DELAY_ADDR_W:0] delay_read_pos;
  logic                     delay_bank_q;
  logic [              1:0] delay_en;
  logic [              1:0] delay_we;
  logic [ DELAY_ADDR_W-1:0] delay_addr        [     2];
  logic [       CELL_W-1:0] delay_rdata       [     2];
  logic [       CELL_W-1:0] behind_value;
  logic                     head_write;
  logic                     head_read;
  logic [  HEAD_ADDR_W-1:0] head_addr;
  logic [       CELL_W-1:0] head_rdata;
  logic [       CELL_W-1:0] head_value_q;

  // Per-cell decisions
  logic                     first;
  logic                     tail;
  logic                     behind_ok;
  logic                     middle_ok;
  key_t                     here;
  key_t                     behind_cell;
  key_t                     wrapped_cell;
  key_t                     prefix_now;
  key_t                     middle_now;
  logic                     new_max;
  logic                     in_window_q;
  logic                     next_in_window;
  key_t                     ahead_candidate;

  // Finish pipeline
  logic [FINISH_STAGES-1:0] finish_q;
  logic [        KEY_W-1:0] fin_max_q;
  logic [        KEY_W-1:0] fin_second_q;
  logic [       CELL_W-1:0] fin_left_q;
  logic [       CELL_W-1:0] fin_right_q;
  logic [   CELL_SUM_W-1:0] fin_sum_q;
  logic [       CELL_W-1:0] fin_mean_q;
  logic [      PIECE_W-1:0] piece_q           [PIECES] [THR_BYTES];
  logic [       PAIR_W-1:0] pair_low_q;
  logic [       PAIR_W-1:0] pair_high_q;
  logic [    PRODUCT_W-1:0] product_q;
  logic                     detected_q;
  logic [   CELL_IDX_W-1:0] max_cell;
  logic [   CELL_IDX_W-1:0] second_cell;

  // Form the job constants
  always_ff @(posedge clk) begin
    n_cells <= COUNT_W'(1) << log_n;
    mask <= CELL_IDX_W'((COUNT_W'(1) << log_n) - 1'b1);
    excl_ext <= COUNT_W'(excl);
    excl_twice <= COUNT_W'(excl) << 1;
    tail_start <= (COUNT_W'(1) << log_n) - COUNT_W'(excl) + 1'b1;
    far_limit <= (COUNT_W'(1) << log_n) - COUNT_W'(excl);
    write_late <= excl[0];
  end

  assign pos_ext = COUNT_W'(cell_pos);
  assign first = cell_first;
  assign tail = pos_ext >= tail_start;
  assign behind_ok = pos_ext >= excl_ext;
  assign middle_ok = pos_ext >= excl_twice;

  // Keep the last EXCL values: position p is written at p + (EXCL odd), and read at
  // p + EXCL - 1, so a write and a read never share a bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= cell_valid;
    end
  end

  always_ff @(posedge clk) begin
    late_pos_q   <= cell_pos[DELAY_ADDR_W:0];
    late_value_q <= cell_value;
  end

  assign delay_write = write_late ? late_valid_q : cell_valid;
  assign delay_write_pos = write_late ? late_pos_q[DELAY_ADDR_W:0] : cell_pos[DELAY_ADDR_W:0];
  assign delay_write_value = write_late ? late_value_q : cell_value;
  assign delay_read_pos = (DELAY_ADDR_W + 1)'(pos_ext + 1'b1 - excl_ext);
  assign delay_read = cell_valid && (excl_ext > COUNT_W'(1)) && (pos_ext + 1'b1 >= excl_ext)
                   && (pos_ext + 1'b1 < n_cells);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      delay_we[b] = delay_write && (delay_write_pos[0] == 1'(b));
      delay_en[b] = delay_we[b] || (delay_read && (delay_read_pos[0] == 1'(b)));
      delay_addr[b] = delay_we[b] ? delay_write_pos[DELAY_ADDR_W:1] :
                                    delay_read_pos[DELAY_ADDR_W:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_delay
    spt_ram_sp #(
        .WIDTH(CELL_W),
        .DEPTH(DELAY_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (delay_en[b]),
        .we   (delay_we[b]),
        .addr (delay_addr[b]),
        .wdata(delay_write_value),
        .rdata(delay_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    delay_bank_q <= delay_read_pos[0];
  end

  assign behind_value = (excl_ext == COUNT_W'(1)) ? prev_value_q : delay_rdata[delay_bank_q];

  // Keep the first EXCL values for the windows that wrap past the end; position a is
  // read two cycles ahead of position N - EXCL + a
  assign head_write = cell_valid && (pos_ext < excl_ext);
  assign head_read = cell_valid && (pos_ext + COUNT_W'(2) >= tail_start)
                  && (pos_ext + COUNT_W'(2) < n_cells);
  assign head_addr = head_write ? HEAD_ADDR_W'(cell_pos) :
                                  HEAD_ADDR_W'(pos_ext + COUNT_W'(2) + excl_ext);

  spt_ram_sp #(
      .WIDTH(CELL_W),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk  (clk),
      .en   (head_write || head_read),
      .we   (head_write),
      .addr (head_addr),
      .wdata(cell_value),
      .rdata(head_rdata)
  );

  always_ff @(posedge clk) begin
    head_value_q <= head_rdata;
  end

  // Compare the new cell with the running results
  assign here = make_key(1'b1, cell_value, cell_index);
  assign behind_cell = make_key(
      behind_ok, behind_value, (cell_index - CELL_IDX_W'(excl_ext)) & mask
  );
  assign wrapped_cell = make_key(tail, head_value_q, (cell_index + CELL_IDX_W'(excl_ext)) & mask);
  assign prefix_now = best(first ? '0 : prefix_q, behind_cell);
  assign middle_now = best(first ? '0 : middle_q, middle_ok ? behind_cell : '0);
  assign new_max = first || (here.key > max_q);
  assign next_in_window = (distance_q + 1'b1 >= excl_ext) && (distance_q + 1'b1 <= far_limit);
  assign ahead_candidate = max_tail_q ? wrapped_cell : (in_window_q ? here : '0);

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      prefix_q <= prefix_now;
      middle_q <= middle_now;
      prev_value_q <= cell_value;
      if (first) begin
        first_value_q <= cell_value;
      end
      if (new_max) begin
        max_q <= here.key;
        max_tail_q <= tail;
        max_pos_q <= cell_pos;
        distance_q <= COUNT_W'(1);
        in_window_q <= excl_ext == COUNT_W'(1);
        behind_q <= tail ? middle_now : prefix_now;
        ahead_q <= tail ? wrapped_cell : '0;
        left_q <= prev_value_q;
        right_due_q <= 1'b1;
      end else begin
        distance_q <= distance_q + 1'b1;
        in_window_q <= next_in_window;
        ahead_q <= best(ahead_q, ahead_candidate);
        right_due_q <= 1'b0;
      end
      if (right_due_q && !new_max) begin
        right_q <= cell_value;
      end
    end
  end

  // Sum with the carry of the low half taken one cycle later
  always_ff @(posedge clk) begin
    if (cell_valid) begin
      {sum_carry_q, sum_low_q} <= (first ? (SUM_LOW_W + 1)'(0) : {1'b0, sum_low_q})
                                + {1'b0, cell_value};
      sum_high_q <= first ? '0 : sum_high_q + SUM_HIGH_W'(sum_carry_q);
    end
  end

  // Finish: second best, neighbours across the wrap, mean, then the detection test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_q <= '0;
    end else begin
      finish_q <= {finish_q[FINISH_STAGES-2:0], finish};
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      fin_max_q <= max_q;
      fin_second_q <= best(behind_q, ahead_q).key;
      fin_left_q <= (max_pos_q == '0) ? prev_value_q : left_q;
      fin_right_q <= (COUNT_W'(max_pos_q) == n_cells - 1'b1) ? first_value_q : right_q;
      fin_sum_q <= {sum_high_q + SUM_HIGH_W'(sum_carry_q), sum_low_q};
    end
    if (finish_q[0]) begin
      fin_mean_q <= CELL_W'(fin_sum_q >> log_n);
    end
    if (finish_q[1]) begin
      for (int k = 0; k < PIECES; k++) begin
        for (int j = 0; j < THR_BYTES; j++) begin
          piece_q[k][j] <= fin_mean_q[k*BYTE_W+:BYTE_W] * thr[j*BYTE_W+:BYTE_W];
        end
      end
    end
    if (finish_q[2]) begin
      pair_low_q  <= join_pieces(piece_q[0][0], piece_q[0][1], piece_q[1][0], piece_q[1][1]);
      pair_high_q <= join_pieces(piece_q[2][0], piece_q[2][1], piece_q[3][0], piece_q[3][1]);
    end
    if (finish_q[3]) begin
      product_q <= {
        pair_high_q + {{HALF_W{1'b0}}, pair_low_q[PAIR_W-1:HALF_W]}, pair_low_q[HALF_W-1:0]
      };
    end
    if (finish_q[4]) begin
      detected_q <= {8'd0, fin_max_q[KEY_W-1:CELL_IDX_W], 8'd0} >= product_q;
    end
  end

  assign result_valid = finish_q[5];
  assign max_value = fin_max_q[KEY_W-1:CELL_IDX_W];
  assign max_cell = ~fin_max_q[CELL_IDX_W-1:0];
  assign second_cell = ~fin_second_q[CELL_IDX_W-1:0];
  assign max_index = CELL_INDEX_W'(max_cell);
  assign left = fin_left_q;
  assign right = fin_right_q;
  assign second_value = fin_second_q[KEY_W-1:CELL_IDX_W];
  assign second_index = CELL_INDEX_W'(second_cell);
  assign mean = fin_mean_q;
  assign detected = detected_q;

endmodule
