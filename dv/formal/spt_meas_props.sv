// Record FIFO order checker

module spt_meas_props
  import spt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 512
) (
    input logic      clk,
    input logic      rst_n,
    input logic      rec_valid,
    input meas_rec_t rec,

    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,

    input logic [31:0] record_drops,
    input logic        record_loss,

    // free choice of the record to follow
    input logic pick
);

  localparam int unsigned HELD_W = $clog2(FIFO_DEPTH) + 2;
  localparam int unsigned WIDE_W = HELD_W + 1;
  localparam int unsigned BEAT_W = 3;
  localparam logic [HELD_W-1:0] RECORD_BEATS = HELD_W'(REC_BEATS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(REC_BEATS - 1);
  localparam int unsigned GAP_LIMIT = REC_BEATS - 1;

  logic                   pop;
  logic                   arrival_q;
  meas_rec_t              arrival_rec_q;
  logic                   arrival_room_q;
  logic                   arrival_pick_q;
  logic                   accepted;
  logic                   dropped;
  logic      [HELD_W-1:0] held_q;
  logic                   loss_since_q;
  logic      [      31:0] drops_q;
  logic      [      31:0] drops_now;
  logic                   follow_q;
  logic      [HELD_W-1:0] ahead_q;
  logic      [BEAT_W-1:0] beat_q;
  meas_rec_t              followed_q;
  logic      [      63:0] expected;
  logic                   due;
  logic      [WIDE_W-1:0] ahead_left;
  logic                   stalled_q;
  logic      [      63:0] stalled_data_q;
  logic                   stalled_last_q;
  logic      [       2:0] gap_q;

  // Lay out one beat as the record table gives it
  function automatic logic [63:0] spec_beat(input meas_rec_t r, input logic [BEAT_W-1:0] beat);
    logic [63:0] word;
    word = '0;
    case (beat)
      3'd0: begin
        word[63:60] = 4'd1;
        word[59:54] = r.channel;
        word[53:46] = r.session;
        word[45:42] = r.gen;
        word[40:0]  = r.sample;
      end
      3'd1: begin
        word[56:46] = r.sec_index;
        word[45:32] = r.code_chip;
        word[31:0]  = r.code_frac;
      end
      3'd2: begin
        word[63:32] = r.carrier_cycles;
        word[31:0]  = r.carrier_phase;
      end
      3'd3: begin
        word[63:32] = r.code_rate;
        word[31:0]  = r.carrier_rate;
      end
      3'd4: begin
        word[63:48] = r.flags;
        word[47:32] = r.cn0;
        word[31:0]  = r.corr_count;
      end
      default: word[31:0] = r.lock_time;
    endcase
    return word;
  endfunction

  // Settle each arrival a cycle later, by the loss pulse
  assign pop = m_axis_tvalid && m_axis_tready;
  assign accepted = arrival_q && !record_loss;
  assign dropped = arrival_q && record_loss;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_q <= 1'b0;
    end else begin
      arrival_q <= rec_valid;
    end
    arrival_rec_q  <= rec;
    arrival_room_q <= held_q + RECORD_BEATS <= HELD_W'(FIFO_DEPTH);
    arrival_pick_q <= pick;
  end

  // Count beats held, drops and the loss owed to the next record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= '0;
      loss_since_q <= 1'b0;
      drops_q      <= '0;
    end else begin
      held_q  <= held_q + (accepted ? RECORD_BEATS : '0) - HELD_W'(pop);
      drops_q <= drops_now;
      if (dropped) begin
        loss_since_q <= 1'b1;
      end else if (accepted) begin
        loss_since_q <= 1'b0;
      end
    end
  end

  assign drops_now = (dropped && (drops_q != '1)) ? drops_q + 1'b1 : drops_q;

  // Follow one accepted record to its last beat
  assign due = follow_q && pop && (ahead_q == '0);
  assign expected = spec_beat(followed_q, beat_q);
  assign ahead_left = WIDE_W'(ahead_q) + WIDE_W'(REC_BEATS) - WIDE_W'(beat_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
      ahead_q  <= '0;
      beat_q   <= '0;
    end else if (follow_q) begin
      if (pop && (ahead_q != '0)) begin
        ahead_q <= ahead_q - 1'b1;
      end else if (due) begin
        beat_q   <= beat_q + 1'b1;
        follow_q <= beat_q != LAST_BEAT;
      end
    end else if (accepted && arrival_pick_q) begin
      follow_q <= 1'b1;
      ahead_q  <= held_q - HELD_W'(pop);
      beat_q   <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!follow_q && accepted && arrival_pick_q) begin
      followed_q                         <= arrival_rec_q;
      followed_q.flags[FLAG_RECORD_LOSS] <= arrival_rec_q.flags[FLAG_RECORD_LOSS] || loss_since_q;
    end
  end

  // Remember a stalled beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= m_axis_tvalid && !m_axis_tready;
    end
    stalled_data_q <= m_axis_tdata;
    stalled_last_q <= m_axis_tlast;
  end

  // Cycles since the last record offered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= 3'(GAP_LIMIT);
    end else if (rec_valid) begin
      gap_q <= '0;
    end else if (gap_q != 3'(GAP_LIMIT)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

`ifdef FORMAL
  // Records come at most once per record length
  m_spacing :
  assume property (@(posedge clk) !rst_n || !rec_valid || (gap_q == 3'(GAP_LIMIT)));

  // Record leaves at its turn, beat by beat, as laid out
  a_order :
  assert property (@(posedge clk) !rst_n || !due
                             || ((m_axis_tdata == expected) && (m_axis_tlast == (beat_q == LAST_BEAT))));

  // Followed record is still held, and no beat comes from nowhere
  a_held :
  assert property (@(posedge clk) !rst_n || !follow_q || (ahead_left <= WIDE_W'(held_q)));
  a_source :
  assert property (@(posedge clk) !rst_n || !m_axis_tvalid || (held_q != '0));

  // Drop only without room for a whole record, and count every drop
  a_drop_full :
  assert property (@(posedge clk) !rst_n || !dropped || !arrival_room_q);
  a_drop_arrival :
  assert property (@(posedge clk) !rst_n || !record_loss || arrival_q);
  a_drop_count :
  assert property (@(posedge clk) !rst_n || (record_drops == drops_now));

  // Stalled beat stays
  a_stall :
  assert property (@(posedge clk) !rst_n || !stalled_q
                             || (m_axis_tvalid && (m_axis_tdata == stalled_data_q)
                                 && (m_axis_tlast == stalled_last_q)));
`else
  int unsigned checks = 0;
  int unsigned beats_checked = 0;
  int unsigned drops_seen = 0;
  int unsigned loss_flags = 0;

  // Count what was checked
  always @(posedge clk) begin
    if (rst_n && due) begin
      beats_checked <= beats_checked + 1;
      if (beat_q == LAST_BEAT) checks <= checks + 1;
      if ((beat_q == 3'd4) && followed_q.flags[FLAG_RECORD_LOSS]) loss_flags <= loss_flags + 1;
    end
    if (rst_n && dropped) drops_seen <= drops_seen + 1;
  end

  m_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid [* GAP_LIMIT]);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      due |-> (m_axis_tdata == expected) && (m_axis_tlast == (beat_q == LAST_BEAT)));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) follow_q |-> ahead_left <= WIDE_W'(held_q));
  a_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> held_q != '0);

  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> !arrival_room_q);
  a_drop_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) record_loss |-> arrival_q);
  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) record_drops == drops_now);

  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
`endif

endmodule
