// Record release checker

module spt_lp_hold_chk
  import spt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned DEPTH        = 4
) (
    input logic clk,
    input logic rst_n,

    // record queue and RAM port
    input logic                   push,
    input logic                   pop,
    input logic [$clog2(DEPTH):0] level,
    input logic                   deferred,

    // accepted markers, pushed records and what each channel keeps
    input logic                            marker_valid,
    input logic                            dump_valid,
    input logic                            marker_kept,
    input logic [$clog2(NUM_CHANNELS)-1:0] marker_index,
    input logic [        SAMPLE_TAG_W-1:0] marker_sample,
    input logic [$clog2(NUM_CHANNELS)-1:0] push_index,
    input logic [        SAMPLE_TAG_W-1:0] push_sample,
    input logic [        NUM_CHANNELS-1:0] held,
    input logic [        NUM_CHANNELS-1:0] pending
);

  localparam int unsigned INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned OWED_W = 2;

  // Records owed to each channel, with the sample tags of the oldest two
  logic [      OWED_W-1:0] owed_q  [NUM_CHANNELS];
  logic [SAMPLE_TAG_W-1:0] oldest_q[NUM_CHANNELS];
  logic [SAMPLE_TAG_W-1:0] newest_q[NUM_CHANNELS];

  // A record with no window is sent at once, behind any record its channel still kept
  a_marker_output :
  assert property (@(posedge clk) disable iff (!rst_n) marker_valid && !marker_kept |=> push);

  // The record queue never overflows, and deferred work never meets a retirement at the RAM port
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> level < ($clog2(
      DEPTH
  ) + 1)'(DEPTH));
  a_hold_port :
  assert property (@(posedge clk) disable iff (!rst_n) !((marker_valid || dump_valid) && deferred));
  a_hold_held_or_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (held & pending) == '0);

  // Every accepted marker gives exactly one record, in marker order. A pushed record is the oldest
  // one owed to its channel, so no held record is overwritten or sent twice, and a record owed to
  // a channel that neither holds it nor waits for a session release is pushed at once.
  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (owed_q[push_index] != '0) && (push_sample == oldest_q[push_index]));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_owed
    logic kept;
    logic pushed;
    assign kept   = held[c] || pending[c];
    assign pushed = push && (push_index == INDEX_W'(c));

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[c] <= OWED_W'(2));
    a_kept_owed :
    assert property (@(posedge clk) disable iff (!rst_n) kept |-> owed_q[c] != '0);
    a_owed_kept :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[c] > OWED_W'(kept) |-> pushed);
  end

  // Count a record owed at each accepted marker and one paid at each push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        owed_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic logic [OWED_W-1:0] owed = owed_q[c];
        automatic logic [SAMPLE_TAG_W-1:0] oldest = oldest_q[c];
        automatic logic [SAMPLE_TAG_W-1:0] newest = newest_q[c];
        if (push && (push_index == INDEX_W'(c))) begin
          oldest = newest;
          owed   = owed - 1'b1;
        end
        if (marker_valid && (marker_index == INDEX_W'(c))) begin
          if (owed == '0) begin
            oldest = marker_sample;
          end else begin
            newest = marker_sample;
          end
          owed = owed + 1'b1;
        end
        owed_q[c]   <= owed;
        oldest_q[c] <= oldest;
        newest_q[c] <= newest;
      end
    end
  end

endmodule
