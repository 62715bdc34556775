// Acquisition job queue

module spt_acq_seq_queue
  import spt_acq_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       push,
    input  job_t       push_job,
    input  logic       pop,
    input  logic       cancel_head,
    input  logic       cancel_tail,
    output logic [1:0] count,
    output logic       head_valid,
    output job_t       head_job,
    output logic       head_cancelled
);

  job_t entry_q[JOB_QUEUE_DEPTH];
  logic [JOB_QUEUE_DEPTH-1:0] cancel_q;
  logic [1:0] count_q;
  logic [JOB_QUEUE_DEPTH-1:0] cancel_now;
  logic [1:0] count_kept;

  // Mark the entries that this abort cancels
  always_comb begin
    cancel_now    = cancel_q;
    cancel_now[0] = cancel_q[0] || (cancel_head && count_q != 2'd0);
    cancel_now[1] = cancel_q[1] || (cancel_tail && count_q == 2'd2);
  end

  assign count_kept = count_q - 2'(pop && count_q != 2'd0);

  // Shift out the head, then append the new job behind the kept ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q[0] <= '0;
      entry_q[1] <= '0;
      cancel_q   <= '0;
      count_q    <= '0;
    end else begin
      if (pop && count_q != 2'd0) begin
        entry_q[0]  <= entry_q[1];
        cancel_q[0] <= cancel_now[1];
        cancel_q[1] <= 1'b0;
      end else begin
        cancel_q <= cancel_now;
      end
      if (push && count_kept != 2'd2) begin
        entry_q[count_kept[0]]  <= push_job;
        cancel_q[count_kept[0]] <= 1'b0;
      end
      count_q <= count_kept + 2'(push && count_kept != 2'd2);
    end
  end

  assign count          = count_q;
  assign head_valid     = (count_q != 2'd0);
  assign head_job       = entry_q[0];
  assign head_cancelled = cancel_q[0];

endmodule
