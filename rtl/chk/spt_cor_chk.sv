// Correlator checker

module spt_cor_chk
  import spt_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      start,
    input logic      flush,
    input logic      beat_valid,
    input logic      beat_marker,
    input logic      beat_last,
    input logic      record_due,
    input logic      fifo_room,
    input logic      dump_valid,
    input logic      dump_ready,
    input dump_rec_t dump_rec,
    input logic      drained
);

  logic last_seen;
  logic marker_seen;

  // note the end of the slot's beats and its marker
  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      last_seen   <= 1'b0;
      marker_seen <= 1'b0;
    end else if (beat_valid) begin
      if (beat_last) last_seen <= 1'b1;
      if (beat_marker) marker_seen <= 1'b1;
    end
  end

  // check that the record FIFO never overflows
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_due |-> fifo_room);

  // check the dump stream handshake
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !dump_valid);
  a_dump_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_valid && !dump_ready |=> dump_valid && $stable(
      dump_rec
  ));

  // check the beats of one slot
  a_one_marker :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_marker |-> !marker_seen);
  a_beat_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !last_seen);
  a_drained_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> $past(beat_valid && beat_last));
  a_drained_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) drained |=> !drained);

endmodule
