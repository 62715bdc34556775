// Accumulator checker

module spt_acq_acc_chk
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768,
    parameter int unsigned BANKS = 4,
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Stream in
    input logic        in_valid,
    input logic        in_first,
    input logic        in_last,
    input frame_kind_e in_kind,
    input logic        in_last_block,

    // Results out
    input logic bin_valid,
    input logic frame_done,

    // Cell reads and the writes they can meet
    input logic                                       s1_read,
    input logic [                  $clog2(N_MAX)-1:0] s1_cell,
    input logic                                       s2_keep,
    input logic                                       s2_add,
    input logic [                  $clog2(N_MAX)-1:0] s2_cell,
    input logic                                       s2_forward,
    input logic                                       s3_keep,
    input logic                                       s3_add,
    input logic [                  $clog2(N_MAX)-1:0] s3_cell,
    input logic                                       s3_forward,
    input logic [                         CELL_W-1:0] s3_forward_value,
    input logic [                         CELL_W-1:0] old_value,
    input logic                                       r_valid,
    input logic [                  $clog2(N_MAX)-1:0] r_cell,
    input logic [                         CELL_W-1:0] r_value,
    input logic [              BANKS*QUEUE_DEPTH-1:0] queue_valid,
    input logic [BANKS*QUEUE_DEPTH*$clog2(N_MAX)-1:0] queue_cell,
    input logic [                          BANKS-1:0] bank_push,
    input logic [                          BANKS-1:0] bank_pop,
    input logic [                          BANKS-1:0] bank_read,
    input logic [                          BANKS-1:0] bank_we,

    // Peak search buffers
    input logic [1:0] delay_we,
    input logic       delay_read,
    input logic       delay_read_bank,
    input logic       head_write,
    input logic       head_read
);

  localparam int unsigned CELL_IDX_W = $clog2(N_MAX);
  localparam int unsigned ENTRIES = BANKS * QUEUE_DEPTH;
  localparam int unsigned OPEN_W = 4;

  logic              in_frame_q;
  logic              s1_pending;
  logic [OPEN_W-1:0] frames_open_q;
  logic [OPEN_W-1:0] results_owed_q;
  logic              data_start;

  // Look for a pending write of the cell being read
  always_comb begin
    s1_pending = r_valid && (r_cell == s1_cell);
    for (int e = 0; e < ENTRIES; e++) begin
      if (queue_valid[e] && (queue_cell[e*CELL_IDX_W+:CELL_IDX_W] == s1_cell)) begin
        s1_pending = 1'b1;
      end
    end
  end

  assign data_start = in_valid && in_first && (in_kind == FRAME_DATA);

  // Count frames and results in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      frames_open_q <= '0;
      results_owed_q <= '0;
    end else begin
      if (in_valid) begin
        in_frame_q <= !in_last;
      end
      frames_open_q  <= frames_open_q + OPEN_W'(data_start) - OPEN_W'(frame_done);
      results_owed_q <= results_owed_q + OPEN_W'(data_start && in_last_block) - OPEN_W'(bin_valid);
    end
  end

  // A frame is L consecutive beats
  a_frame_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> in_valid && !in_first);
  a_frame_starts :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_frame_q |-> in_first);

  // Every data frame is reported once, and only a few are in flight
  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> frames_open_q != '0);
  a_frames_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) frames_open_q <= OPEN_W'(2));
  a_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid |-> results_owed_q != '0);
  a_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) results_owed_q <= OPEN_W'(2));
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid |=> !bin_valid);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> !frame_done);

  // A read that meets a pending write takes the forwarded value at every stage
  a_forward_read :
  assert property (@(posedge clk) disable iff (!rst_n) s1_read && s1_pending |=> s2_forward);
  a_forward_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_keep && s2_add && r_valid && (r_cell == s2_cell)
    |=> s3_forward && (s3_forward_value == $past(
      r_value
  )));
  a_forward_add :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_keep && s3_add && r_valid && (r_cell == s3_cell) |-> old_value == r_value);
  a_forward_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_keep && s3_add && s3_forward && !(r_valid && (r_cell == s3_cell)) |-> old_value == s3_forward_value);

  // A bank reads or writes, never both, and a write queue never overflows
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[b] && bank_we[b]));
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_push[b] && queue_valid[b*QUEUE_DEPTH+QUEUE_DEPTH-1] |-> bank_pop[b]);
  end

  // The peak buffers see one access a cycle
  a_delay_port :
  assert property (@(posedge clk) disable iff (!rst_n) delay_read |-> !delay_we[delay_read_bank]);
  a_head_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_write && head_read));

  // Cover the hazards
  c_forward_read :
  cover property (@(posedge clk) disable iff (!rst_n) s1_read && s1_pending);
  c_forward_add :
  cover property (@(posedge clk) disable iff (!rst_n)
    s3_keep && s3_add && r_valid && (r_cell == s3_cell));
  c_queue_push :
  cover property (@(posedge clk) disable iff (!rst_n) bank_push != '0);

endmodule
