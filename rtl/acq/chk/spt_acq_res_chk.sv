// Results unit checker

module spt_acq_res_chk
  import spt_acq_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 32,
    parameter int unsigned OUTQ_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Sequencer and accumulator events
    input logic job_start,
    input logic job_end,
    input logic bin_valid,
    input logic credit_take,
    input logic credit_release,
    input logic credit_avail,
    input logic summary_done,

    // Internal state
    input logic                        summary_due,
    input logic                        start_summary,
    input logic                        staged,
    input logic                        writing,
    input logic                        writing_bin,
    input logic [                 2:0] reserved,
    input logic [                 2:0] held_bins,
    input logic [$clog2(FIFO_DEPTH):0] filled,
    input logic                        rd_inflight,
    input logic [$clog2(OUTQ_DEPTH):0] outq_level,

    // Record stream
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH) + 2;
  localparam int unsigned CAPACITY = RECORD_BEATS * (RECORD_SLOTS + 1);

  logic [LEVEL_W-1:0] beats;
  logic [        2:0] beat_in_record_q;

  assign beats = LEVEL_W'(filled) + LEVEL_W'(rd_inflight) + LEVEL_W'(outq_level);

  // Count beats within a record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_in_record_q <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      beat_in_record_q <= m_axis_tlast ? '0 : beat_in_record_q + 1'b1;
    end
  end

  // Stream handshake
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);
  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready
    |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
  a_five_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tlast == (beat_in_record_q == 3'(RECORD_BEATS - 1)));

  // A bin result always has its reservation and a free staging slot
  a_bin_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) bin_valid |-> reserved != '0);
  a_bin_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid |-> !staged && !(writing && writing_bin) && (held_bins < 3'(RECORD_SLOTS)));

  // Credits stay within the four record slots
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_avail);
  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) credit_release |-> reserved != '0);
  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reserved + held_bins <= 3'(RECORD_SLOTS));

  // The FIFO never holds more than four bin records and one summary
  a_fifo_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) beats <= LEVEL_W'(CAPACITY));
  a_fifo_depth :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= ($clog2(
      FIFO_DEPTH
  ) + 1)'(FIFO_DEPTH));

  // The summary follows every bin of its job, and the next job waits for it
  a_summary_last :
  assert property (@(posedge clk) disable iff (!rst_n) start_summary |-> reserved == '0 && !staged);
  a_start_after_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> !summary_due && !(writing && !writing_bin));
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> !summary_due);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) summary_done |=> !summary_done);

  c_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) reserved + held_bins == 3'(RECORD_SLOTS));

endmodule
