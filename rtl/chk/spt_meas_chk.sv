// Record FIFO checks of spt_meas

module spt_meas_chk #(
    parameter int unsigned FIFO_DEPTH  = 512,
    parameter int unsigned OUTQ_DEPTH  = 4,
    parameter int unsigned REC_BEATS   = 6,
    // Proofs and their tests build smaller FIFOs
    parameter int unsigned MIN_RECORDS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                          rec_valid,
    input logic                          rec_loss_flag,
    input logic                          take,
    input logic                          drop,
    input logic                          publish,
    input logic                          stage_valid_q,
    input logic                          stage_free,
    input logic [                   2:0] stage_beat_q,
    input logic                          stage_loss_flag,
    input logic                          loss_pending_q,
    input logic [$clog2(FIFO_DEPTH)-1:0] wr_ptr_q,
    input logic [$clog2(FIFO_DEPTH)-1:0] rd_ptr_q,
    input logic [  $clog2(FIFO_DEPTH):0] reserved_q,
    input logic [  $clog2(FIFO_DEPTH):0] filled_q,
    input logic                          rd_go,
    input logic                          rd_inflight_q,
    input logic [  $clog2(OUTQ_DEPTH):0] outq_level_q,
    input logic                          ram_we
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;

  logic [LEVEL_W-1:0] staged_beats;
  logic [  PTR_W-1:0] stored_beats;

  assign staged_beats = stage_valid_q ? LEVEL_W'(stage_beat_q) : '0;
  assign stored_beats = wr_ptr_q - rd_ptr_q;

  // Hold at least 64 whole records
  if (FIFO_DEPTH < MIN_RECORDS * REC_BEATS) begin : g_depth_check
    $error("record FIFO of %0d beats holds fewer than %0d records", FIFO_DEPTH, MIN_RECORDS);
  end

  // Pointers wrap at the depth
  if (FIFO_DEPTH != (1 << PTR_W)) begin : g_power_check
    $error("record FIFO depth %0d is not a power of two", FIFO_DEPTH);
  end

  // The loop processor sends a record at most once per record length in cycles
  a_record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid [* (REC_BEATS - 1)]);

  // Levels stay inside the RAM and the output queue
  a_reserved_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= LEVEL_W'(FIFO_DEPTH));
  a_filled_limit :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q + staged_beats <= reserved_q);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    stored_beats == PTR_W'(filled_q + staged_beats));
  a_outq_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    LEVEL_W'(outq_level_q) + LEVEL_W'(rd_inflight_q) <= LEVEL_W'(OUTQ_DEPTH));

  // A record is taken only with room for all its beats, and dropped only without
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> reserved_q + LEVEL_W'(REC_BEATS) <= LEVEL_W'(FIFO_DEPTH));
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> !stage_free || (reserved_q + LEVEL_W'(REC_BEATS) > LEVEL_W'(FIFO_DEPTH)));
  a_take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> take ^ drop);

  // The record after a loss carries the flag
  a_loss_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && (loss_pending_q || rec_loss_flag) |=> stage_loss_flag);
  a_loss_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> loss_pending_q);

  // A record's beats are written back to back, reads take only published beats
  a_write_burst :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == stage_valid_q);
  a_publish :
  assert property (@(posedge clk) disable iff (!rst_n)
    publish |-> stage_beat_q == 3'(REC_BEATS - 1));
  a_read_published :
  assert property (@(posedge clk) disable iff (!rst_n) rd_go |-> filled_q != '0);
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_go && ram_we));

  // Published beats move on whenever the port and the queue are free
  a_stream_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (filled_q != '0) && !stage_valid_q && (outq_level_q == '0) && !rd_inflight_q |-> rd_go);

endmodule
