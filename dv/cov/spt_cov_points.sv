// Test-plan cover points

// Correlator: dump edges, two records on one sample, saturation
module spt_cov_cor
  import spt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                restart,
    input logic [OFFSET_W-1:0] offset,
    input logic                push_first,
    input logic                push_second,
    input logic [NUM_CORR-1:0] sat
);

  c_epoch_first_sample : cover property (@(posedge clk) rst_n && restart && (offset == '0));
  c_epoch_last_sample : cover property (@(posedge clk) rst_n && restart && (offset == '1));
  c_dump_and_marker : cover property (@(posedge clk) rst_n && push_first && push_second);
  c_saturated_dump : cover property (@(posedge clk) rst_n && restart && (sat != '0));

endmodule

// Engine: every slot of a block loaded, channel stops by cause
module spt_cov_engine
  import spt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   load,
    input logic [  CHANNEL_W-1:0] channel,
    input logic [BLOCK_TAG_W-1:0] block_tag,
    input logic                   evt_valid,
    input cause_e                 cause
);

  logic [CHANNELS_PER_ENGINE-1:0] loaded_q;
  logic [        BLOCK_TAG_W-1:0] tag_q;

  // Collect the slots loaded for one block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= '0;
      tag_q    <= '0;
    end else if (load) begin
      tag_q    <= block_tag;
      loaded_q <= ((block_tag == tag_q) ? loaded_q : '0) | (CHANNELS_PER_ENGINE'(1) << channel[SLOT_W-1:0]);
    end
  end

  c_all_slots_active : cover property (@(posedge clk) rst_n && (loaded_q == '1));
  c_stop_overrun : cover property (@(posedge clk) rst_n && evt_valid && (cause == CAUSE_OVERRUN));
  c_stop_parity : cover property (@(posedge clk) rst_n && evt_valid && (cause == CAUSE_PARITY));

endmodule

// Measurement records: loss and a stalled stream
module spt_cov_meas (
    input logic clk,
    input logic rst_n,
    input logic drop,
    input logic m_axis_tvalid,
    input logic m_axis_tready
);

  c_record_loss : cover property (@(posedge clk) rst_n && drop);
  c_stream_stall : cover property (@(posedge clk) rst_n && m_axis_tvalid && !m_axis_tready);

endmodule

bind spt_cor spt_cov_cor u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .offset     (corr.beat_offset),
    .push_first (push_first),
    .push_second(push_second),
    .sat        (sat)
);

bind spt_engine spt_cov_engine u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .load     (slot_bus.load),
    .channel  (slot_bus.channel),
    .block_tag(slot_bus.block_tag),
    .evt_valid(host.evt_valid),
    .cause    (host.evt.cause)
);

bind spt_meas spt_cov_meas u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .drop         (drop),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
);
