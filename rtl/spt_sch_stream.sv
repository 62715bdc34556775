// Sample stream from the engine buffer

module spt_sch_stream
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot control
    input logic start,
    input logic half,
    input logic primed,
    input logic abort,

    // buffer read port
    output logic                  buf_rd_req,
    output logic [BUF_ADDR_W-1:0] buf_rd_addr,
    input  logic                  buf_rd_grant,
    input  logic                  buf_rd_valid,
    input  logic [BUF_WORD_W-1:0] buf_rd_data,

    // sample stream
    output logic                smp_valid,
    input  logic                smp_ready,
    output logic [SAMPLE_W-1:0] smp_data,
    output logic [OFFSET_W-1:0] smp_offset
);

  localparam int unsigned SUB_W = 2;
  localparam int unsigned WORD_SAMPLES = 1 << SUB_W;
  localparam int unsigned WORD_PTR_W = OFFSET_W - SUB_W;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);

  logic                                    active;
  logic                                    primed_seen;
  logic                                    half_q;
  logic [    WORD_PTR_W:0]                 rd_word;
  logic [  FIFO_DEPTH-1:0][BUF_WORD_W-1:0] fifo;
  logic [  FIFO_PTR_W-1:0]                 wr_ptr;
  logic [  FIFO_PTR_W-1:0]                 rd_ptr;
  logic [    FIFO_PTR_W:0]                 count;
  logic [    OFFSET_W-1:0]                 next_offset;
  logic                                    all_sent;
  logic                                    push;
  logic                                    pop;
  logic                                    advance;
  logic                                    last_taken;
  logic [WORD_SAMPLES-1:0][  SAMPLE_W-1:0] head;

  // Keep the FIFO topped up, counting the read in flight
  assign buf_rd_req = active && !rd_word[WORD_PTR_W]
      && ((count + (FIFO_PTR_W + 1)'(buf_rd_valid)) < (FIFO_PTR_W + 1)'(FIFO_DEPTH));
  assign buf_rd_addr = {half_q, rd_word[WORD_PTR_W-1:0]};
  assign push = active && buf_rd_valid;

  // Move the next sample to the output register
  assign head = fifo[rd_ptr];
  assign advance = active && (primed || primed_seen) && !all_sent && (count != '0)
      && (!smp_valid || smp_ready);
  assign pop = advance && (next_offset[SUB_W-1:0] == '1);
  assign last_taken = smp_valid && smp_ready && (smp_offset == LAST_OFFSET);

  // Step the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      primed_seen <= 1'b0;
      half_q      <= 1'b0;
      rd_word     <= '0;
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      count       <= '0;
      next_offset <= '0;
      all_sent    <= 1'b0;
      smp_valid   <= 1'b0;
    end else if (start) begin
      active      <= 1'b1;
      primed_seen <= 1'b0;
      half_q      <= half;
      rd_word     <= '0;
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      count       <= '0;
      next_offset <= '0;
      all_sent    <= 1'b0;
      smp_valid   <= 1'b0;
    end else if (abort || last_taken) begin
      active    <= 1'b0;
      smp_valid <= 1'b0;
    end else begin
      if (primed) primed_seen <= 1'b1;
      if (buf_rd_grant) rd_word <= rd_word + 1'b1;
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + (FIFO_PTR_W + 1)'(push) - (FIFO_PTR_W + 1)'(pop);

      if (advance) begin
        smp_valid   <= 1'b1;
        next_offset <= next_offset + 1'b1;
        if (next_offset == LAST_OFFSET) all_sent <= 1'b1;
      end else if (smp_ready) begin
        smp_valid <= 1'b0;
      end
    end
  end

  // Register the payload
  always_ff @(posedge clk) begin
    if (push) fifo[wr_ptr] <= buf_rd_data;
    if (advance) begin
      smp_data   <= head[next_offset[SUB_W-1:0]];
      smp_offset <= next_offset;
    end
  end

endmodule
