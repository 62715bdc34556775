// Dump record FIFO

module spt_cor_fifo
  import spt_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      push_first,
    input  dump_rec_t first_rec,
    input  logic      push_second,
    input  dump_rec_t second_rec,
    input  logic      pop,
    output logic      head_valid,
    output dump_rec_t head_rec,
    output logic      room
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  dump_rec_t               entry_q    [DEPTH];
  logic      [  PTR_W-1:0] write_q;
  logic      [  PTR_W-1:0] read_q;
  logic      [COUNT_W-1:0] count_q;
  logic      [  PTR_W-1:0] write_next;
  logic      [COUNT_W-1:0] push_count;
  logic                    do_pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // report room for two records, the most one cycle brings
  assign room       = (count_q <= COUNT_W'(DEPTH - 2));
  assign head_valid = (count_q != '0);
  assign head_rec   = entry_q[read_q];
  assign write_next = next_ptr(write_q);
  assign push_count = COUNT_W'(push_first) + COUNT_W'(push_first && push_second);
  assign do_pop     = pop && head_valid;

  // move the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_first) write_q <= push_second ? next_ptr(write_next) : write_next;
      if (do_pop) read_q <= next_ptr(read_q);
      count_q <= count_q + push_count - COUNT_W'(do_pop);
    end
  end

  // store records
  always_ff @(posedge clk) begin
    if (push_first) entry_q[write_q] <= first_rec;
    if (push_first && push_second) entry_q[write_next] <= second_rec;
  end

endmodule
