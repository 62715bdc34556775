// Formal harness of the record FIFO

module spt_meas_fv
  import spt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic        rec_valid,
    input logic [11:0] lanes,
    input logic        m_axis_tready,
    input logic        pick,

    // measurement sequence, apart from the FIFO
    input logic                      block_ready,
    input logic [   BLOCK_TAG_W-1:0] block_tag,
    input logic [       POWER_W-1:0] power_avg,
    input logic [SAMPLE_COUNT_W-1:0] sample_count,
    input logic                      meas_enable,
    input logic                      meas_restart,
    input logic [              31:0] meas_period,
    input logic [SAMPLE_COUNT_W-1:0] meas_first
);

  logic             start_q = 1'b1;
  meas_rec_t        rec;
  logic             m_axis_tvalid;
  logic      [63:0] m_axis_tdata;
  logic             m_axis_tlast;

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if meas_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if rec_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_ctl_if ctl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start :
  assume property (@(posedge clk) !start_q || !rst_n);

  // Place a free bit in every beat, the loss flag among them
  always_comb begin
    rec                         = '0;
    rec.channel[0]              = lanes[0];
    rec.sample[0]               = lanes[1];
    rec.code_chip[0]            = lanes[2];
    rec.sec_index[0]            = lanes[3];
    rec.carrier_phase[1]        = lanes[4];
    rec.carrier_cycles[0]       = lanes[5];
    rec.carrier_rate[2]         = lanes[6];
    rec.code_rate[0]            = lanes[7];
    rec.flags[FLAG_RECORD_LOSS] = lanes[8];
    rec.flags[FLAG_CODE_LOCK]   = lanes[9];
    rec.corr_count[3]           = lanes[10];
    rec.lock_time[4]            = lanes[11];
  end

  assign rec_bus.valid = rec_valid;
  assign rec_bus.rec   = rec;

  assign block_bus.block_ready = block_ready;
  assign block_bus.block_tag   = block_tag;
  assign block_bus.power_avg   = power_avg;
  assign ctl_bus.sample_count  = sample_count;
  assign ctl_bus.meas_enable   = meas_enable;
  assign ctl_bus.meas_restart  = meas_restart;
  assign ctl_bus.meas_period   = meas_period;
  assign ctl_bus.meas_first    = meas_first;

  spt_meas #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .block        (block_bus),
      .meas         (meas_bus),
      .rec          (rec_bus),
      .ctl          (ctl_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  spt_meas_props #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .record_drops (ctl_bus.record_drops),
      .record_loss  (ctl_bus.record_loss),
      .pick         (pick)
  );

  // Lemmas that close the induction. Beats sit in stream order in the output queue, the read
  // in flight, the RAM and the stage, records are framed by the count of beats sent, and the
  // followed record's beats sit where the checker expects them.
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned POS_W = PTR_W + 3;

  logic      [      2:0] sent_beat_q;
  logic      [POS_W-1:0] stored;
  logic      [POS_W-1:0] ram_base;
  logic      [POS_W-1:0] stage_base;
  logic      [POS_W-1:0] stage_left;
  logic      [POS_W-1:0] owed;
  logic                  accepted;
  logic                  beats_ok;
  meas_rec_t             arrived;

  // Count beats sent, modulo the record length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_beat_q <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      sent_beat_q <= (sent_beat_q == 3'(REC_BEATS - 1)) ? '0 : sent_beat_q + 1'b1;
    end
  end

  function automatic logic [2:0] beat_at(input logic [POS_W-1:0] position);
    return 3'((POS_W'(sent_beat_q) + position) % POS_W'(REC_BEATS));
  endfunction

  // A word at a stream position is the followed record's beat there, if any
  function automatic logic placed(input logic [POS_W-1:0] position, input logic [63:0] word);
    logic [POS_W-1:0] index;
    index = position - POS_W'(u_props.ahead_q) + POS_W'(u_props.beat_q);
    if (!u_props.follow_q || (position < POS_W'(u_props.ahead_q))
        || (index > POS_W'(REC_BEATS - 1))) begin
      return 1'b1;
    end
    return word == u_props.spec_beat(u_props.followed_q, index[2:0]);
  endfunction

  assign stored     = POS_W'(u_dut.reserved_q) - stage_left;
  assign ram_base   = POS_W'(u_dut.outq_level_q) + POS_W'(u_dut.rd_inflight_q);
  assign stage_base = ram_base + stored;
  assign stage_left = u_dut.stage_valid_q ? POS_W'(REC_BEATS) - POS_W'(u_dut.stage_beat_q) : '0;
  assign accepted   = u_props.arrival_q && !ctl_bus.record_loss;
  assign owed       = POS_W'(u_props.held_q) + (accepted ? POS_W'(REC_BEATS) : '0);

  always_comb begin
    beats_ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (POS_W'(i) < POS_W'(u_dut.outq_level_q)) begin
        beats_ok &= placed(POS_W'(i), u_dut.outq_data_q[2'(u_dut.outq_head_q+2'(i))]);
        beats_ok &= u_dut.outq_last_q[2'(u_dut.outq_head_q+2'(i))] == (beat_at(
            POS_W'(i)
        ) == 3'(REC_BEATS - 1));
      end
    end
    if (u_dut.rd_inflight_q) begin
      beats_ok &= placed(POS_W'(u_dut.outq_level_q), u_dut.ram_rdata);
      beats_ok &= u_dut.rd_last_q == (beat_at(POS_W'(u_dut.outq_level_q)) == 3'(REC_BEATS - 1));
    end
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if (POS_W'(k) < stored) begin
        beats_ok &= placed(ram_base + POS_W'(k),
                           u_dut.u_fifo_ram.g_flops.mem[PTR_W'(u_dut.rd_ptr_q+PTR_W'(k))]);
      end
    end
    for (int b = 0; b < REC_BEATS; b++) begin
      if (u_dut.stage_valid_q && (3'(b) >= u_dut.stage_beat_q)) begin
        beats_ok &= placed(
            stage_base + POS_W'(b) - POS_W'(u_dut.stage_beat_q),
            u_props.spec_beat(
                u_dut.stage_rec_q, 3'(b))
        );
      end
    end
  end

  always_comb begin
    arrived = u_props.arrival_rec_q;
    arrived.flags[FLAG_RECORD_LOSS] = u_props.arrival_rec_q.flags[FLAG_RECORD_LOSS]
                                   || u_props.loss_since_q;
  end

  l_count :
  assert property (@(posedge clk) !rst_n || (owed == stage_base + stage_left));
  l_reserved :
  assert property (@(posedge clk) !rst_n
                                || ((u_dut.reserved_q <= (PTR_W + 1)'(FIFO_DEPTH))
                                    && (POS_W'(u_dut.reserved_q) >= stage_left)
                                    && (stored <= POS_W'(FIFO_DEPTH))
                                    && (PTR_W'(stored) == u_dut.wr_ptr_q - u_dut.rd_ptr_q)));
  l_filled :
  assert property (@(posedge clk) !rst_n
                              || (POS_W'(u_dut.filled_q) + (u_dut.stage_valid_q ? POS_W'(u_dut.stage_beat_q) : '0)
                                  == POS_W'(stored)));
  l_frame :
  assert property (@(posedge clk) !rst_n || ((u_dut.rd_beat_q == beat_at(
      ram_base
  )) && (beat_at(
      stage_base
  ) == (u_dut.stage_valid_q ? u_dut.stage_beat_q : '0)) && (!u_props.follow_q || (beat_at(
      POS_W'(u_props.ahead_q)
  ) == u_props.beat_q))));
  l_ranges :
  assert property (@(posedge clk) !rst_n
                              || ((sent_beat_q <= 3'(REC_BEATS - 1))
                                  && (!u_props.follow_q || (u_props.beat_q <= 3'(REC_BEATS - 1)))
                                  && (u_dut.stage_beat_q <= 3'(REC_BEATS - 1))
                                  && (u_dut.rd_beat_q <= 3'(REC_BEATS - 1))
                                  && (u_props.gap_q <= 3'(REC_BEATS - 1))
                                  && (4'(u_dut.outq_level_q) + 4'(u_dut.rd_inflight_q) <= 4'd4)
                                  && (u_dut.outq_tail_q == u_dut.outq_head_q + 2'(u_dut.outq_level_q))));
  l_beats :
  assert property (@(posedge clk) !rst_n || beats_ok);
  l_stage :
  assert property (@(posedge clk) !rst_n || !accepted
                             || (u_dut.stage_valid_q && (u_dut.stage_beat_q == '0)
                                 && (u_dut.stage_rec_q == arrived)));
  l_loss :
  assert property (@(posedge clk) !rst_n
                            || (u_dut.loss_pending_q == (u_props.arrival_q ? ctl_bus.record_loss
                                                                           : u_props.loss_since_q)));
  l_gap :
  assert property (@(posedge clk) !rst_n || !u_dut.stage_valid_q
                           || (u_props.gap_q == u_dut.stage_beat_q));
  l_drops :
  assert property (@(posedge clk) !rst_n || (u_dut.drops_q == u_props.drops_now));

endmodule
