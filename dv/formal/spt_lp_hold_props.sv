// Record release checker

module spt_lp_hold_props
  import spt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = 2,
    parameter int unsigned RETIRE_GAP    = 16,
    parameter int unsigned RELEASE_BOUND = 32
) (
    input logic clk,
    input logic rst_n,

    input logic            marker_valid,
    input meas_rec_t       marker_rec,
    input logic            marker_boc,
    input logic      [7:0] marker_window,

    input logic                 dump_valid,
    input logic [CHANNEL_W-1:0] dump_channel,
    input logic                 dump_lock,
    input logic                 dump_side_peak,
    input logic                 dump_slip,

    input logic                 sess_valid,
    input logic [CHANNEL_W-1:0] sess_channel,

    input logic      out_valid,
    input meas_rec_t out_rec,

    // free choice of the marker to follow
    input logic pick
);

  localparam int unsigned OWED_W = 4;
  localparam int unsigned GAP_W = $clog2(RETIRE_GAP + 1);
  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 1);

  logic      [   OWED_W-1:0] owed_q      [NUM_CHANNELS];
  logic                      out_owed;
  logic                      follow_q;
  logic      [CHANNEL_W-1:0] channel_q;
  meas_rec_t                 followed_q;
  logic                      held_q;
  logic      [          7:0] left_q;
  logic                      seen_q;
  logic                      lock_q;
  logic                      side_q;
  logic                      slip_q;
  logic                      boc_q;
  logic                      released_q;
  logic                      lock_out_q;
  logic                      side_out_q;
  logic                      slip_out_q;
  logic      [   OWED_W-1:0] ahead_q;
  logic      [   WAIT_W-1:0] wait_q;
  logic      [    GAP_W-1:0] gap_q;

  logic                      start;
  logic                      own_marker;
  logic                      own_dump;
  logic                      own_sess;
  logic                      own_out;
  logic                      due;
  logic                      window_done;
  logic                      early;
  logic                      lock_early;
  meas_rec_t                 expected;
  logic                      match;

  // Count the records each channel is owed
  assign out_owed = owed_q[out_rec.channel] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) owed_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        owed_q[c] <= owed_q[c] + OWED_W'(marker_valid && (marker_rec.channel == CHANNEL_W'(c)))
                   - OWED_W'(out_valid && (out_rec.channel == CHANNEL_W'(c)));
      end
    end
  end

  // Follow one marker to its record
  assign start = marker_valid && pick && !follow_q;
  assign own_marker = marker_valid && (marker_rec.channel == channel_q);
  assign own_dump = dump_valid && (dump_channel == channel_q);
  assign own_sess = sess_valid && (sess_channel == channel_q);
  assign own_out = follow_q && out_valid && (out_rec.channel == channel_q);
  assign due = own_out && (ahead_q == '0);

  // Release by the last window dump, or early by a marker or a session event
  assign window_done = held_q && own_dump && (left_q == 8'd1);
  assign early = held_q && (own_marker || own_sess);
  assign lock_early = seen_q ? lock_q : followed_q.flags[FLAG_CODE_LOCK];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_q   <= 1'b0;
      held_q     <= 1'b0;
      released_q <= 1'b0;
      ahead_q    <= '0;
      wait_q     <= '0;
    end else if (start) begin
      follow_q <= 1'b1;
      held_q <= marker_window != '0;
      released_q <= marker_window == '0;
      ahead_q    <= owed_q[marker_rec.channel] - OWED_W'(out_valid && (out_rec.channel == marker_rec.channel));
      wait_q <= '0;
    end else if (follow_q) begin
      if (window_done || early) begin
        held_q     <= 1'b0;
        released_q <= 1'b1;
      end
      if (released_q && (wait_q != '1)) begin
        wait_q <= wait_q + 1'b1;
      end
      if (own_out && (ahead_q != '0)) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (due) begin
        follow_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      channel_q  <= marker_rec.channel;
      followed_q <= marker_rec;
      left_q     <= marker_window;
      seen_q     <= 1'b0;
      lock_q     <= 1'b1;
      side_q     <= 1'b0;
      slip_q     <= 1'b0;
      boc_q      <= marker_boc;
      lock_out_q <= marker_rec.flags[FLAG_CODE_LOCK];
      side_out_q <= marker_rec.flags[FLAG_SIDE_PEAK];
      slip_out_q <= 1'b0;
    end else if (held_q) begin
      if (own_dump) begin
        left_q <= left_q - 1'b1;
        seen_q <= 1'b1;
        lock_q <= lock_q && dump_lock;
        side_q <= side_q || dump_side_peak;
        slip_q <= slip_q || dump_slip;
      end
      if (window_done) begin
        lock_out_q <= lock_q && dump_lock;
        side_out_q <= side_q || dump_side_peak;
        slip_out_q <= slip_q || dump_slip;
      end else if (early) begin
        lock_out_q <= lock_early;
        side_out_q <= boc_q;
        slip_out_q <= slip_q;
      end
    end
  end

  // The record as the marker gave it, with the flags of its release
  always_comb begin
    expected                       = followed_q;
    expected.flags[FLAG_CODE_LOCK] = lock_out_q;
    expected.flags[FLAG_SIDE_PEAK] = side_out_q;
    expected.flags[FLAG_CYCLE_SLIP] = followed_q.flags[FLAG_CYCLE_SLIP] || slip_out_q;
  end

  assign match = released_q && (out_rec == expected);

  // Cycles since the last retired record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= GAP_W'(RETIRE_GAP - 1);
    end else if (marker_valid || dump_valid) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(RETIRE_GAP - 1)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

`ifdef FORMAL
  // One record retires at a time, paced by the loop processor
  m_one :
  assume property (@(posedge clk) !rst_n || !(marker_valid && dump_valid));
  m_gap :
  assume property (@(posedge clk) !rst_n || !(marker_valid || dump_valid)
                           || (gap_q == GAP_W'(RETIRE_GAP - 1)));

  // A session event kills a record of its channel retiring in the same cycle
  m_sess_marker :
  assume property (@(posedge clk) !rst_n || !(sess_valid && marker_valid
                                                             && (sess_channel == marker_rec.channel)));
  m_sess_dump :
  assume property (@(posedge clk) !rst_n || !(sess_valid && dump_valid
                                                           && (sess_channel == dump_channel)));

  // Nothing is released that no marker owes
  a_owed :
  assert property (@(posedge clk) !rst_n || !out_valid || out_owed);

  // The followed record leaves once, released, in its channel's order, as the marker gave it
  a_record :
  assert property (@(posedge clk) !rst_n || !due || match);

  // A released record leaves within the bound
  a_bound :
  assert property (@(posedge clk) !rst_n || !follow_q || (wait_q < WAIT_W'(RELEASE_BOUND)));
`else
  int unsigned checks = 0;
  int unsigned held_checks = 0;
  int unsigned early_checks = 0;
  int unsigned max_wait = 0;
  logic        was_held_q;
  logic        was_early_q;

  // Count what was checked
  always @(posedge clk) begin
    if (start) begin
      was_held_q  <= marker_window != '0;
      was_early_q <= 1'b0;
    end else if (follow_q && early) begin
      was_early_q <= 1'b1;
    end
    if (rst_n && due) begin
      checks <= checks + 1;
      if (was_held_q) held_checks <= held_checks + 1;
      if (was_early_q) early_checks <= early_checks + 1;
      if (int'(wait_q) > max_wait) max_wait <= int'(wait_q);
    end
  end

  m_one :
  assume property (@(posedge clk) disable iff (!rst_n) !(marker_valid && dump_valid));
  m_gap :
  assume property (@(posedge clk) disable iff (!rst_n)
      marker_valid || dump_valid |=> !(marker_valid || dump_valid) [* (RETIRE_GAP - 1)]);
  m_sess_marker :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(sess_valid && marker_valid && (sess_channel == marker_rec.channel)));
  m_sess_dump :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(sess_valid && dump_valid && (sess_channel == dump_channel)));

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_owed);
  a_record :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> match);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) follow_q |-> wait_q < WAIT_W'(RELEASE_BOUND));
`endif

endmodule
