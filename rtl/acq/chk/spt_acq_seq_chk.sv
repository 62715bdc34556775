// Sequencer checker

module spt_acq_seq_chk
  import spt_acq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               fwd_valid,
    input logic               fwd_first,
    input logic               fwd_last,
    input frame_meta_t        fwd_meta,
    input logic        [ 1:0] queued,
    input logic               running,
    input job_t               current,
    input logic               push,
    input logic               credit_take,
    input logic               credit_release,
    input logic               credit_avail,
    input logic               snap_rd_en,
    input logic        [15:0] snap_rd_addr,
    input logic               snap_valid,
    input logic        [17:0] snap_len,
    input logic               job_start,
    input logic               job_end,
    input logic               summary_done,
    input logic               frame_start,
    input logic               frame_done,
    input logic        [ 7:0] pending
);

  logic code_seen;
  logic job_open;
  logic summary_due;
  logic bin_open;

  // Follow the job events and the code frame of the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_seen   <= 1'b0;
      job_open    <= 1'b0;
      summary_due <= 1'b0;
      bin_open    <= 1'b0;
    end else begin
      if (job_start) begin
        code_seen <= 1'b0;
        job_open  <= 1'b1;
      end else if (fwd_valid && fwd_last && fwd_meta.kind == FRAME_CODE) begin
        code_seen <= 1'b1;
      end
      if (job_end) begin
        job_open    <= 1'b0;
        summary_due <= 1'b1;
      end else if (summary_done) begin
        summary_due <= 1'b0;
      end
      if (credit_take) begin
        bin_open <= 1'b1;
      end else if (credit_release || (fwd_valid && fwd_first && fwd_meta.kind == FRAME_DATA &&
                                      fwd_meta.last_block)) begin
        bin_open <= 1'b0;
      end
    end
  end

  // Check that frames are contiguous and keep their description
  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid && !$past(
      fwd_valid && !fwd_last
  ) |-> fwd_first);
  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid && !fwd_last |=> fwd_valid && !fwd_first);
  a_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid && !fwd_first |-> $stable(
      fwd_meta
  ));

  // Check that a job's code frame comes before its data frames
  a_code_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid && fwd_first && fwd_meta.kind == FRAME_DATA |-> code_seen);

  // Check the record credits
  a_credit_avail :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_avail);
  a_credit_once :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> !bin_open);
  a_release_open :
  assert property (@(posedge clk) disable iff (!rst_n) credit_release |-> bin_open);

  // Check the queue and the running job
  a_queue_limit :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= 2'd2);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queued != 2'd2);
  a_current_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(
      running
  ) |-> $stable(
      current
  ));

  // Check the snapshot reads
  a_snap_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_rd_en |-> snap_valid && ({snap_rd_addr, 2'b11} < snap_len));

  // Check the job events
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> job_open && !job_start);
  a_start_after_summary :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_open && !summary_due);
  a_frames_done :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> pending == '0);
  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> pending != '0 || frame_start);

endmodule
