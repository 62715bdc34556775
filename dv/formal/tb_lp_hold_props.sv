// Record release property test

module tb_lp_hold_props;
  import spt_pkg::*;

  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned RETIRE_GAP = 16;
  localparam int unsigned RELEASE_BOUND = 32;
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned MIN_CHECKS = 1000;
  localparam int unsigned MIN_HELD = 300;
  localparam int unsigned MIN_EARLY = 100;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         marker_valid;
  meas_rec_t                    marker_rec;
  logic                         marker_boc;
  logic      [             7:0] marker_window;
  logic                         dump_valid;
  logic      [   CHANNEL_W-1:0] dump_channel;
  logic                         dump_lock;
  logic                         dump_side_peak;
  logic                         dump_slip;
  logic                         sess_valid;
  logic      [   CHANNEL_W-1:0] sess_channel;
  logic                         out_valid;
  meas_rec_t                    out_rec;
  logic                         pick;
  logic      [NUM_CHANNELS-1:0] channel_boc;
  int                           gap;

  always #1 clk = ~clk;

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
      .dump_slip     (dump_slip),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (out_valid),
      .out_rec       (out_rec)
  );

  spt_lp_hold_props #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .RETIRE_GAP   (RETIRE_GAP),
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
      .dump_slip     (dump_slip),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (out_valid),
      .out_rec       (out_rec),
      .pick          (pick)
  );

  function automatic meas_rec_t random_rec(input int channel);
    meas_rec_t r;
    for (int i = 0; i < $bits(meas_rec_t); i++) begin
      r[i] = 1'($urandom_range(0, 1));
    end
    r.channel = CHANNEL_W'(channel);
    return r;
  endfunction

  // Retire a marker or a dump every 16 cycles or more, with session events at any time
  initial begin
    rst_n          = 1'b0;
    marker_valid   = 1'b0;
    marker_rec     = '0;
    marker_boc     = 1'b0;
    marker_window  = '0;
    dump_valid     = 1'b0;
    dump_channel   = '0;
    dump_lock      = 1'b0;
    dump_side_peak = 1'b0;
    dump_slip      = 1'b0;
    sess_valid     = 1'b0;
    sess_channel   = '0;
    pick           = 1'b0;
    channel_boc    = 4'b0111;
    gap            = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int channel;
      @(negedge clk);
      if (cycle % 50000 == 49999) begin
        $display("cycle %0d: reset, %0d records checked, %0d held, %0d released early", cycle,
                 u_props.checks, u_props.held_checks, u_props.early_checks);
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      gap          = gap + 1;
      channel      = $urandom_range(0, NUM_CHANNELS - 1);
      marker_valid = 1'b0;
      dump_valid   = 1'b0;
      if ((gap >= int'(RETIRE_GAP)) && ($urandom_range(0, 99) < 30)) begin
        gap = 0;
        if ($urandom_range(0, 2) == 0) begin
          marker_valid = 1'b1;
        end else begin
          dump_valid = 1'b1;
        end
      end
      marker_rec = random_rec(channel);
      marker_boc = channel_boc[channel];
      marker_window = 8'($urandom_range(0, 3));
      dump_channel = CHANNEL_W'(channel);
      dump_lock = $urandom_range(0, 3) != 0;
      dump_side_peak = channel_boc[channel] && ($urandom_range(0, 3) == 0);
      dump_slip = $urandom_range(0, 7) == 0;
      sess_channel = CHANNEL_W'($urandom_range(0, NUM_CHANNELS - 1));
      sess_valid = ($urandom_range(0, 99) < 2) &&
          !(marker_valid && (sess_channel == marker_rec.channel)) &&
          !(dump_valid && (sess_channel == dump_channel));
      pick = $urandom_range(0, 1) == 0;
    end

    $display("%0d records checked, %0d held, %0d released early, longest wait %0d cycles",
             u_props.checks, u_props.held_checks, u_props.early_checks, u_props.max_wait);
    if (u_props.checks < MIN_CHECKS) begin
      $display("TEST FAILED: fewer than %0d records checked", MIN_CHECKS);
    end else if (u_props.held_checks < MIN_HELD) begin
      $display("TEST FAILED: fewer than %0d held records checked", MIN_HELD);
    end else if (u_props.early_checks < MIN_EARLY) begin
      $display("TEST FAILED: fewer than %0d early releases checked", MIN_EARLY);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
