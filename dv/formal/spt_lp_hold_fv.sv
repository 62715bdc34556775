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
  end

  assign marker_boc    = channel_boc[marker_rec.channel[0]];
  assign marker_window = {6'd0, marker_window_low};
  assign dump_valid    = dump_in_valid && channel_boc[dump_chan];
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
      .dump_side_peak(dump_side_peak),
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
      .dump_side_peak(dump_side_peak),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (out_valid),
      .out_rec       (out_rec),
      .pick          (pick)
  );

endmodule
