// Intake and snapshot checker

module spt_acq_in_chk
  import spt_acq_pkg::*;
#(
    parameter int unsigned SNAP_SAMPLES = 131072
) (
    input logic clk,
    input logic rst_n,

    // capture control and status
    input logic                      start,
    input logic                      busy,
    input logic                      snap_valid,
    input logic                      done,
    input logic                      accept,
    input logic [SAMPLE_COUNT_W-1:0] sample_count,

    // sequencer reads
    input logic        rd_en,
    input logic [15:0] rd_addr,
    input logic        rd_valid,

    // host reads
    input logic        host_req,
    input logic [15:0] host_addr,
    input logic        host_ack,
    input logic        host_valid,

    // snapshot port
    input logic ram_we,
    input logic wr_valid,
    input logic wr_pending,
    input logic wr_go
);

  localparam int unsigned SNAP_WORDS = SNAP_SAMPLES / SNAP_LANES;
  localparam int unsigned READ_LATENCY = 2;

  // Sequencer data exactly two cycles after the read
  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ##READ_LATENCY rd_valid);

  a_rd_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(rd_en, READ_LATENCY));

  // Host reads only on request, never beside the sequencer
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_req);

  a_ack_yields :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> !rd_en && !wr_pending);

  a_host_latency :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> ##READ_LATENCY host_valid);

  a_host_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid |-> $past(
      host_ack, READ_LATENCY
  ));

  // Word addresses inside the snapshot
  a_rd_addr :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_addr < 16'(SNAP_WORDS));

  a_host_addr :
  assert property (@(posedge clk) disable iff (!rst_n) host_req |-> host_addr < 16'(SNAP_WORDS));

  // A write has the port alone
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !rd_en && !host_ack);

  // A held word leaves before the next one is packed
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !wr_pending || wr_go);

  // Capture status
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy && !snap_valid);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !done |=> busy || done);

  a_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && snap_valid && $past(busy));

  a_valid_or_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(busy && snap_valid));

  // Sample counter steps by one per accepted sample
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> sample_count == $past(
      sample_count
  ) + 1'b1);

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> $stable(sample_count));

endmodule
