// Record release and the record output

module spt_lp_hold
  import spt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    // A completed marker, held for WINDOW dumps
    input logic            marker_valid,
    input meas_rec_t       marker_rec,
    input logic            marker_boc,
    input logic      [7:0] marker_window,

    // A processed dump, with its reported lock, side-peak flag and slip
    input logic                 dump_valid,
    input logic [CHANNEL_W-1:0] dump_channel,
    input logic                 dump_lock,
    input logic                 dump_side_peak,
    input logic                 dump_slip,

    // Session events release a held record at once
    input logic                 sess_valid,
    input logic [CHANNEL_W-1:0] sess_channel,

    output logic      out_valid,
    output meas_rec_t out_rec
);

  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  // The stream unit needs a cycle for each beat of a record
  localparam int unsigned SPACING = REC_BEATS;
  localparam int unsigned GAP_W = $clog2(SPACING);
  localparam logic [LEVEL_W-1:0] PENDING_ROOM = LEVEL_W'(DEPTH - 3);

  // Work for the RAM port in the cycle after a marker that released an older record
  typedef enum logic [1:0] {
    DEFER_NONE,
    DEFER_WRITE,
    DEFER_PUSH
  } defer_e;

  logic      [NUM_CHANNELS-1:0] held_q;
  logic      [NUM_CHANNELS-1:0] pending_q;
  logic      [             7:0] left_q         [NUM_CHANNELS];
  logic      [NUM_CHANNELS-1:0] lock_q;
  logic      [NUM_CHANNELS-1:0] side_q;
  logic      [NUM_CHANNELS-1:0] seen_q;
  logic      [NUM_CHANNELS-1:0] slip_q;
  logic      [NUM_CHANNELS-1:0] boc_q;

  logic      [      ADDR_W-1:0] marker_index;
  logic      [      ADDR_W-1:0] dump_index;
  logic      [      ADDR_W-1:0] sess_index;
  logic                         marker_release;
  logic                         marker_keep;
  logic                         dump_held;
  logic                         dump_last;
  logic                         dump_lock_new;
  logic                         dump_side_new;
  logic                         dump_slip_new;

  // RAM port
  logic                         ram_en;
  logic                         ram_we;
  logic      [      ADDR_W-1:0] ram_addr;
  meas_rec_t                    ram_wdata;
  meas_rec_t                    ram_rdata;
  logic                         pending_any;
  logic      [      ADDR_W-1:0] pending_pick;
  logic                         pending_read;

  // Deferred work, reads in flight and direct records
  defer_e                       defer_q;
  meas_rec_t                    defer_rec_q;
  logic      [      ADDR_W-1:0] defer_index_q;
  logic                         read_q;
  logic                         read_lock_q;
  logic                         read_side_q;
  logic                         read_seen_q;
  logic                         read_slip_q;
  logic                         direct_q;
  meas_rec_t                    direct_rec_q;

  // Output queue
  meas_rec_t                    queue_q        [       DEPTH];
  logic      [       PTR_W-1:0] write_ptr_q;
  logic      [       PTR_W-1:0] read_ptr_q;
  logic      [     LEVEL_W-1:0] level_q;
  logic                         push;
  meas_rec_t                    push_rec;
  logic                         pop;
  logic      [       GAP_W-1:0] gap_q;

  assign marker_index = ADDR_W'(marker_rec.channel);
  assign dump_index = ADDR_W'(dump_channel);
  assign sess_index = ADDR_W'(sess_channel);

  // A marker first releases whatever its channel still holds, waiting for a window or for the
  // release of a session event, so that no held record is overwritten
  assign marker_release = marker_valid && (held_q[marker_index] || pending_q[marker_index]);
  assign marker_keep = marker_valid && (marker_window != '0);
  assign dump_held = dump_valid && held_q[dump_index];
  assign dump_last = left_q[dump_index] == 8'd1;
  assign dump_lock_new = lock_q[dump_index] && dump_lock;
  assign dump_side_new = side_q[dump_index] || dump_side_peak;
  assign dump_slip_new = slip_q[dump_index] || dump_slip;

  // Pick the lowest channel waiting for a release after a session event
  always_comb begin
    pending_any  = 1'b0;
    pending_pick = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (pending_q[c]) begin
        pending_any  = 1'b1;
        pending_pick = ADDR_W'(c);
      end
    end
  end

  // One RAM operation a cycle: retirement first, then deferred work, then session releases.
  // A session release waits while the queue holds more than one record, so that the two
  // records one marker can release always find room.
  assign pending_read = !marker_valid && !dump_valid && (defer_q == DEFER_NONE) && pending_any
                     && ((level_q + LEVEL_W'(read_q || direct_q)) <= PENDING_ROOM);

  // The address follows whichever input may use the port, and a kept marker is always written in
  // the cycle after, which keeps the channel's hold state off the address and enables. A read
  // that nobody takes is harmless. Deferred work never meets a retirement, because retirements
  // are 16 cycles apart.
  always_comb begin
    if (defer_q == DEFER_WRITE) begin
      ram_addr = defer_index_q;
    end else if (marker_valid) begin
      ram_addr = marker_index;
    end else if (dump_valid) begin
      ram_addr = dump_index;
    end else begin
      ram_addr = pending_pick;
    end
  end

  assign ram_en    = marker_valid || dump_valid || (defer_q == DEFER_WRITE) || pending_read;
  assign ram_we    = defer_q == DEFER_WRITE;
  assign ram_wdata = defer_rec_q;

  spt_ram_sp #(
      .WIDTH($bits(meas_rec_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_held (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Track what each channel holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q    <= '0;
      pending_q <= '0;
    end else begin
      if (marker_valid) begin
        held_q[marker_index]    <= marker_keep;
        pending_q[marker_index] <= 1'b0;
      end
      if (dump_held && dump_last) begin
        held_q[dump_index] <= 1'b0;
      end
      if (pending_read) begin
        pending_q[pending_pick] <= 1'b0;
      end
      if (sess_valid && held_q[sess_index]) begin
        held_q[sess_index]    <= 1'b0;
        pending_q[sess_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (marker_valid) begin
      left_q[marker_index] <= marker_window;
      lock_q[marker_index] <= 1'b1;
      side_q[marker_index] <= 1'b0;
      seen_q[marker_index] <= 1'b0;
      slip_q[marker_index] <= 1'b0;
      boc_q[marker_index]  <= marker_boc;
    end
    if (dump_held) begin
      left_q[dump_index] <= left_q[dump_index] - 1'b1;
      lock_q[dump_index] <= dump_lock_new;
      side_q[dump_index] <= dump_side_new;
      seen_q[dump_index] <= 1'b1;
      slip_q[dump_index] <= dump_slip_new;
    end
  end

  // Note the flags of a release and the work left for the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      defer_q  <= DEFER_NONE;
      read_q   <= 1'b0;
      direct_q <= 1'b0;
    end else begin
      defer_q  <= DEFER_NONE;
      read_q   <= marker_release || (dump_held && dump_last) || pending_read;
      direct_q <= (marker_valid && !marker_release && !marker_keep) || (defer_q == DEFER_PUSH);
      if (marker_keep) begin
        defer_q <= DEFER_WRITE;
      end else if (marker_release) begin
        defer_q <= DEFER_PUSH;
      end
    end
  end

  always_ff @(posedge clk) begin
    // An early release sets the side-peak flag of a sine-BOC record only
    if (marker_release) begin
      read_lock_q <= lock_q[marker_index];
      read_side_q <= boc_q[marker_index];
      read_seen_q <= seen_q[marker_index];
      read_slip_q <= slip_q[marker_index];
    end else if (dump_held && dump_last) begin
      read_lock_q <= dump_lock_new;
      read_side_q <= dump_side_new;
      read_seen_q <= 1'b1;
      read_slip_q <= dump_slip_new;
    end else begin
      read_lock_q <= lock_q[pending_pick];
      read_side_q <= boc_q[pending_pick];
      read_seen_q <= seen_q[pending_pick];
      read_slip_q <= slip_q[pending_pick];
    end
    defer_rec_q   <= marker_rec;
    defer_index_q <= marker_index;
    direct_rec_q  <= (defer_q == DEFER_PUSH) ? defer_rec_q : marker_rec;
  end

  // Queue released and direct records, one in each cycle at most
  always_comb begin
    push     = read_q || direct_q;
    push_rec = direct_rec_q;
    if (read_q) begin
      push_rec                        = ram_rdata;
      push_rec.flags[FLAG_SIDE_PEAK]  = read_side_q;
      push_rec.flags[FLAG_CYCLE_SLIP] = ram_rdata.flags[FLAG_CYCLE_SLIP] || read_slip_q;
      // Keep the code lock of the marker, held in the RAM, when the window saw no dump
      if (read_seen_q) begin
        push_rec.flags[FLAG_CODE_LOCK] = read_lock_q;
      end
    end
  end

  assign pop = (level_q != '0) && (gap_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
      gap_q       <= '0;
      out_valid   <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q   <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
      out_valid <= pop;
      if (pop) begin
        gap_q <= GAP_W'(SPACING - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_ptr_q] <= push_rec;
    end
    if (pop) begin
      out_rec <= queue_q[read_ptr_q];
    end
  end

endmodule
