// Measurement sequence and record stream

module spt_meas
  import spt_pkg::*;
#(
    // Record FIFO beats, a power of two
    parameter int unsigned FIFO_DEPTH = 512
) (
    input logic clk,
    input logic rst_n,

    spt_block_if.observer block,
    spt_meas_if.meas      meas,
    spt_rec_if.meas       rec,
    spt_ctl_if.meas       ctl,

    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast
);

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned BEAT_INDEX_W = 3;
  localparam int unsigned OUTQ_DEPTH = 4;
  localparam int unsigned OUTQ_PTR_W = $clog2(OUTQ_DEPTH);
  localparam int unsigned OUTQ_LEVEL_W = OUTQ_PTR_W + 1;
  localparam int unsigned HALF_W = SAMPLE_COUNT_W / 2;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(REC_BEATS - 1);
  localparam logic [LEVEL_W-1:0] RECORD_BEATS = LEVEL_W'(REC_BEATS);
  localparam logic [LEVEL_W-1:0] ROOM_LIMIT = LEVEL_W'(FIFO_DEPTH - REC_BEATS);

  // Measurement sequence
  logic                           enable_q;
  logic      [SAMPLE_COUNT_W-1:0] point_q;
  logic                           step1_q;
  logic                           step2_q;
  logic      [          HALF_W:0] sum_low_q;
  logic                           below_low_q;
  logic                           below_high_q;
  logic                           equal_high_q;
  logic      [SAMPLE_COUNT_W-1:0] next_point_q;
  logic                           passed_q;

  // Record FIFO
  logic                           stage_valid_q;
  meas_rec_t                      incoming;
  meas_rec_t                      stage_rec_q;
  logic      [  BEAT_INDEX_W-1:0] stage_beat_q;
  logic                           stage_free;
  logic                           room;
  logic                           take;
  logic                           drop;
  logic                           publish;
  logic      [         PTR_W-1:0] wr_ptr_q;
  logic      [         PTR_W-1:0] rd_ptr_q;
  logic      [       LEVEL_W-1:0] reserved_q;
  logic      [       LEVEL_W-1:0] filled_q;
  logic                           loss_pending_q;
  logic                           loss_pulse_q;
  logic      [              31:0] drops_q;

  // RAM port
  logic                           ram_en;
  logic                           ram_we;
  logic      [         PTR_W-1:0] ram_addr;
  logic      [        BEAT_W-1:0] ram_wdata;
  logic      [        BEAT_W-1:0] ram_rdata;

  // Read side and output queue
  logic                           rd_go;
  logic                           rd_inflight_q;
  logic                           rd_last_q;
  logic      [  BEAT_INDEX_W-1:0] rd_beat_q;
  logic      [        BEAT_W-1:0] outq_data_q    [OUTQ_DEPTH];
  logic                           outq_last_q    [OUTQ_DEPTH];
  logic      [    OUTQ_PTR_W-1:0] outq_head_q;
  logic      [    OUTQ_PTR_W-1:0] outq_tail_q;
  logic      [  OUTQ_LEVEL_W-1:0] outq_level_q;
  logic                           outq_pop;

  // Lay out one beat of a record
  function automatic logic [BEAT_W-1:0] record_beat(input meas_rec_t r,
                                                    input logic [BEAT_INDEX_W-1:0] beat);
    case (beat)
      3'd0: return {REC_TYPE_MEAS, r.channel, r.session, r.gen, 1'b0, r.sample};
      3'd1: return {7'b0, r.sec_index, r.code_chip, r.code_frac};
      3'd2: return {r.carrier_cycles, r.carrier_phase};
      3'd3: return {r.code_rate, r.carrier_rate};
      3'd4: return {r.flags, r.cn0, r.corr_count};
      default: return BEAT_W'(r.lock_time);
    endcase
  endfunction

  // Follow the enable and restart at the first point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      point_q  <= '0;
      step1_q  <= 1'b0;
      step2_q  <= 1'b0;
    end else begin
      enable_q <= ctl.meas_enable;
      if (ctl.meas_restart) begin
        point_q <= ctl.meas_first;
        step1_q <= 1'b0;
        step2_q <= 1'b0;
      end else begin
        step1_q <= enable_q && block.block_ready;
        step2_q <= step1_q && enable_q;
        if (step2_q && enable_q && passed_q) begin
          point_q <= next_point_q;
        end
      end
    end
  end

  // Compare the point with the samples handed over and form the next one
  always_ff @(posedge clk) begin
    sum_low_q <= {1'b0, point_q[HALF_W-1:0]} + {1'b0, ctl.meas_period};
    below_low_q <= point_q[HALF_W-1:0] < ctl.sample_count[HALF_W-1:0];
    below_high_q <= point_q[SAMPLE_COUNT_W-1:HALF_W] < ctl.sample_count[SAMPLE_COUNT_W-1:HALF_W];
    equal_high_q <= point_q[SAMPLE_COUNT_W-1:HALF_W] == ctl.sample_count[SAMPLE_COUNT_W-1:HALF_W];
    next_point_q <= {
      point_q[SAMPLE_COUNT_W-1:HALF_W] + HALF_W'(sum_low_q[HALF_W]), sum_low_q[HALF_W-1:0]
    };
    passed_q <= below_high_q || (equal_high_q && below_low_q);
  end

  assign meas.meas_valid = enable_q;
  assign meas.meas_sample = point_q[SAMPLE_TAG_W-1:0];

  // Admit whole records only
  assign stage_free = !stage_valid_q || (stage_beat_q == LAST_BEAT);
  assign room = reserved_q <= ROOM_LIMIT;
  assign take = rec.valid && stage_free && room;
  assign drop = rec.valid && !take;
  assign publish = stage_valid_q && (stage_beat_q == LAST_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_beat_q <= '0;
      loss_pending_q <= 1'b0;
      loss_pulse_q <= 1'b0;
      drops_q <= '0;
    end else begin
      loss_pulse_q <= drop;
      if (take) begin
        stage_valid_q  <= 1'b1;
        stage_beat_q   <= '0;
        loss_pending_q <= 1'b0;
      end else if (publish) begin
        stage_valid_q <= 1'b0;
      end else if (stage_valid_q) begin
        stage_beat_q <= stage_beat_q + 1'b1;
      end
      if (drop) begin
        loss_pending_q <= 1'b1;
        if (drops_q != '1) begin
          drops_q <= drops_q + 1'b1;
        end
      end
    end
  end

  // Flag the first record after a loss
  always_comb begin
    incoming = rec.rec;
    incoming.flags[FLAG_RECORD_LOSS] = rec.rec.flags[FLAG_RECORD_LOSS] || loss_pending_q;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stage_rec_q <= incoming;
    end
  end

  assign ctl.record_drops = drops_q;
  assign ctl.record_loss = loss_pulse_q;

  // Writes take the port first, reads fill the output queue
  assign rd_go = !stage_valid_q && (filled_q != '0)
              && ((outq_level_q + OUTQ_LEVEL_W'(rd_inflight_q)) < OUTQ_LEVEL_W'(OUTQ_DEPTH));
  assign ram_en = stage_valid_q || rd_go;
  assign ram_we = stage_valid_q;
  assign ram_addr = stage_valid_q ? wr_ptr_q : rd_ptr_q;
  assign ram_wdata = record_beat(stage_rec_q, stage_beat_q);

  spt_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Track pointers and levels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      reserved_q <= '0;
      filled_q <= '0;
      rd_beat_q <= '0;
      rd_inflight_q <= 1'b0;
      rd_last_q <= 1'b0;
    end else begin
      if (stage_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      reserved_q <= reserved_q + (take ? RECORD_BEATS : '0) - LEVEL_W'(rd_go);
      filled_q <= filled_q + (publish ? RECORD_BEATS : '0) - LEVEL_W'(rd_go);
      rd_inflight_q <= rd_go;
      if (rd_go) begin
        rd_ptr_q  <= rd_ptr_q + 1'b1;
        rd_last_q <= rd_beat_q == LAST_BEAT;
        rd_beat_q <= (rd_beat_q == LAST_BEAT) ? '0 : rd_beat_q + 1'b1;
      end
    end
  end

  // Queue beats for the stream
  assign outq_pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outq_head_q  <= '0;
      outq_tail_q  <= '0;
      outq_level_q <= '0;
    end else begin
      if (rd_inflight_q) begin
        outq_tail_q <= outq_tail_q + 1'b1;
      end
      if (outq_pop) begin
        outq_head_q <= outq_head_q + 1'b1;
      end
      outq_level_q <= outq_level_q + OUTQ_LEVEL_W'(rd_inflight_q) - OUTQ_LEVEL_W'(outq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_inflight_q) begin
      outq_data_q[outq_tail_q] <= ram_rdata;
      outq_last_q[outq_tail_q] <= rd_last_q;
    end
  end

  assign m_axis_tvalid = rst_n && (outq_level_q != '0);
  assign m_axis_tdata  = outq_data_q[outq_head_q];
  assign m_axis_tlast  = outq_last_q[outq_head_q];

endmodule
