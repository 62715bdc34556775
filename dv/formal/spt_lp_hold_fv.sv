// Formal harness of the record release

module spt_lp_hold_fv
  import spt_pkg::*;
#(
    parameter int unsigned RELEASE_BOUND = 32
) (
    input logic clk,
    input logic rst_n,

    input logic       marker_valid,
    input logic [5:0] marker_lanes,
    input logic [1:0] marker_window_low,
    input logic [1:0] channel_boc,

    input logic dump_in_valid,
    input logic dump_chan,
    input logic dump_lock,
    input logic dump_side_peak,
    input logic dump_slip,

    input logic sess_valid,
    input logic sess_chan,

    input logic pick
);

  localparam int unsigned NUM_CHANNELS = 2;

  logic                         start_q = 1'b1;
  logic      [NUM_CHANNELS-1:0] boc_q;
  meas_rec_t                    marker_rec;
  logic                         marker_boc;
  logic      [             7:0] marker_window;
  logic                         dump_valid;
  logic                         dump_side_boc;
  logic      [   CHANNEL_W-1:0] dump_channel;
  logic      [   CHANNEL_W-1:0] sess_channel;
  logic                         out_valid;
  meas_rec_t                    out_rec;

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start :
  assume property (@(posedge clk) !start_q || !rst_n);

  // Keep each channel's modulation
  always_ff @(posedge clk) boc_q <= channel_boc;
  m_boc :
  assume property (@(posedge clk) start_q || (channel_boc == boc_q));

  // Place free bits in the channel, the content and both judged flags
  always_comb begin
    marker_rec                       = '0;
    marker_rec.channel[0]            = marker_lanes[0];
    marker_rec.session[0]            = marker_lanes[1];
    marker_rec.sample[0]             = marker_lanes[2];
    marker_rec.code_rate[0]          = marker_lanes[3];
    marker_rec.flags[FLAG_CODE_LOCK] = marker_lanes[4];
    marker_rec.flags[FLAG_SIDE_PEAK] = marker_lanes[5];
    marker_rec.flags[FLAG_CYCLE_SLIP] = marker_lanes[0] ^ marker_lanes[5];
  end

  assign marker_boc    = channel_boc[marker_rec.channel[0]];
  assign marker_window = {6'd0, marker_window_low};
  assign dump_valid    = dump_in_valid;
  assign dump_side_boc = dump_side_peak && channel_boc[dump_chan];
  assign dump_channel  = CHANNEL_W'(dump_chan);
  assign sess_channel  = CHANNEL_W'(sess_chan);

  spt_lp_hold #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .marker_valid  (marker_valid),
      .marker_rec    (marker_rec),
      .marker_boc    (marker_boc),
      .marker_window (marker_window),
      .dump_valid    (dump_valid),
      .dump_channel  (dump_channel),
      .dump_lock     (dump_lock),
      .dump_side_peak(dump_side_boc),
      .dump_slip     (dump_slip),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (out_valid),
      .out_rec       (out_rec)
  );

  spt_lp_hold_props #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .RELEASE_BOUND(RELEASE_BOUND)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .marker_valid  (marker_valid),
      .marker_rec    (marker_rec),
      .marker_boc    (marker_boc),
      .marker_window (marker_window),
      .dump_valid    (dump_valid),
      .dump_channel  (dump_channel),
      .dump_lock     (dump_lock),
      .dump_side_peak(dump_side_boc),
      .dump_slip     (dump_slip),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (out_valid),
      .out_rec       (out_rec),
      .pick          (pick)
  );

  // Lemmas that close the induction. Every record a channel is owed stands in one of eight
  // places, listed in the order in which they leave: the output register, the four queue
  // entries, the RAM read or direct record being pushed, the record of a deferred push, and
  // the channel's RAM word while it is held or waits for a session release.
  localparam int unsigned PLACES = 8;
  localparam int unsigned RAM_PLACE = PLACES - 1;

  logic      [      PLACES-1:0] place_valid;
  meas_rec_t                    place_rec        [      PLACES];
  logic      [             3:0] owned            [NUM_CHANNELS];
  logic      [             3:0] passed;
  logic                         found;
  logic      [             2:0] found_place;
  logic      [NUM_CHANNELS-1:0] in_ram;
  meas_rec_t                    ram_word         [NUM_CHANNELS];
  logic                         defer_write;
  logic                         defer_push;
  logic      [             1:0] queued;
  logic      [             2:0] waiting;
  logic      [             2:0] pops_left;
  logic                         followed_channel;
  meas_rec_t                    held_rec;
  logic                         pending_lock;
  logic                         held_ok;
  logic                         place_ok;
  logic                         owed_ok;
  logic                         left_ok;

  // Name the DUT's deferred work by its encoding, which the proof front end cannot reach
  assign defer_write = u_dut.defer_q == 2'd1;
  assign defer_push = u_dut.defer_q == 2'd2;
  assign queued = u_dut.write_ptr_q - u_dut.read_ptr_q;
  assign followed_channel = u_props.channel_q[0];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in_ram[c] = u_dut.held_q[c] || u_dut.pending_q[c];
      ram_word[c] = (defer_write && (u_dut.defer_index_q == 1'(c))) ? u_dut.defer_rec_q
                  : u_dut.u_held.g_flops.mem[c];
    end
  end

  // Lay out the places in leaving order
  always_comb begin
    place_valid[0] = out_valid;
    place_rec[0]   = out_rec;
    for (int i = 0; i < 4; i++) begin
      place_valid[1+i] = 3'(i) < u_dut.level_q;
      place_rec[1+i]   = u_dut.queue_q[u_dut.read_ptr_q+2'(i)];
    end
    place_valid[5]         = u_dut.push;
    place_rec[5]           = u_dut.push_rec;
    place_valid[6]         = defer_push;
    place_rec[6]           = u_dut.defer_rec_q;
    place_valid[RAM_PLACE] = in_ram[followed_channel];
    place_rec[RAM_PLACE]   = ram_word[followed_channel];
  end

  // Count each channel's records, and find the followed one by the records ahead of it
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      owned[c] = 4'(in_ram[c]);
      for (int p = 0; p < RAM_PLACE; p++) begin
        if (place_valid[p] && (place_rec[p].channel == CHANNEL_W'(c))) owned[c] = owned[c] + 1'b1;
      end
    end
    passed      = '0;
    found       = 1'b0;
    found_place = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_valid[p] && ((p == RAM_PLACE) || (place_rec[p].channel == u_props.channel_q))
          && !found) begin
        if (passed == u_props.ahead_q) begin
          found       = 1'b1;
          found_place = 3'(p);
        end else begin
          passed = passed + 1'b1;
        end
      end
    end
  end

  // Check the followed record where it stands. Held, the RAM word is the marker and the window
  // state is the checker's. Waiting after a session event, its release flags are the window's
  // code lock so far and a side peak. Anywhere else it is the record expected at the output.
  assign held_rec = ram_word[followed_channel];
  assign pending_lock = u_dut.seen_q[followed_channel] ? u_dut.lock_q[followed_channel]
                      : held_rec.flags[FLAG_CODE_LOCK];
  assign held_ok = (held_rec == u_props.followed_q)
                && (u_dut.left_q[followed_channel] == u_props.left_q)
                && (u_dut.seen_q[followed_channel] == u_props.seen_q)
                && (u_dut.lock_q[followed_channel] == u_props.lock_q)
                && (u_dut.side_q[followed_channel] == u_props.side_q)
                && (u_dut.slip_q[followed_channel] == u_props.slip_q)
                && (u_dut.boc_q[followed_channel] == u_props.boc_q);

  always_comb begin
    place_ok = 1'b0;
    if (found) begin
      if (found_place == 3'(RAM_PLACE)) begin
        place_ok = u_props.held_q ? (u_dut.held_q[followed_channel] && held_ok)
                 : (u_dut.pending_q[followed_channel] && (held_rec == u_props.followed_q)
                    && (pending_lock == u_props.lock_out_q)
                    && (u_dut.boc_q[followed_channel] == u_props.side_out_q)
                    && (u_dut.slip_q[followed_channel] == u_props.slip_out_q));
      end else begin
        place_ok = !u_props.held_q && (place_rec[found_place] == u_props.expected);
      end
    end
  end

  // Count the records in the queue or about to enter it, and the pops owed before the next
  // retirement can add two more
  assign waiting = u_dut.level_q + 3'(u_dut.push) + 3'(defer_push);
  assign pops_left = (5'(u_dut.gap_q) <= 5'd15 - 5'(u_props.gap_q))
                   ? 3'((5'd15 - 5'(u_props.gap_q) - 5'(u_dut.gap_q)) / 5'd6 + 5'd1) : 3'd0;

  assign owed_ok = (owned[0] == u_props.owed_q[0]) && (owned[1] == u_props.owed_q[1]);
  assign left_ok = (!u_dut.held_q[0] || (u_dut.left_q[0] != '0))
                && (!u_dut.held_q[1] || (u_dut.left_q[1] != '0));

  l_owed :
  assert property (@(posedge clk) !rst_n || owed_ok);
  l_follow :
  assert property (@(posedge clk) !rst_n || !u_props.follow_q || place_ok);
  l_state :
  assert property (@(posedge clk) !rst_n || !u_props.follow_q
                   || ((u_props.channel_q[CHANNEL_W-1:1] == '0)
                       && (u_props.released_q != u_props.held_q)
                       && (u_props.released_q || (u_props.wait_q == '0))
                       && (u_props.released_q || (u_props.left_q != '0))));
  l_ram :
  assert property (@(posedge clk) !rst_n
                   || ((!in_ram[0] || (ram_word[0].channel == CHANNEL_W'(0)))
                       && (!in_ram[1] || (ram_word[1].channel == CHANNEL_W'(1)))
                       && ((u_dut.held_q & u_dut.pending_q) == '0) && left_ok));
  l_queue :
  assert property (@(posedge clk) !rst_n
                   || ((u_dut.level_q <= 3'd4) && (queued == 2'(u_dut.level_q))
                       && (waiting <= 3'd4) && (waiting <= 3'd2 + pops_left)
                       && !(u_dut.read_q && u_dut.direct_q)
                       && (u_dut.gap_q <= 3'd5) && (!out_valid || (u_dut.gap_q == 3'd5))));
  l_defer :
  assert property (@(posedge clk) !rst_n
                   || ((u_dut.defer_q != 2'd3)
                       && (!defer_write || (u_dut.held_q[u_dut.defer_index_q]
                                            && (u_dut.defer_rec_q.channel
                                                == CHANNEL_W'(u_dut.defer_index_q))))
                       && (!(defer_write || defer_push) || (u_props.gap_q == '0))));


endmodule
