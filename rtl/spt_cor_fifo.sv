// Dump record FIFO

module spt_cor_fifo
  import spt_pkg::*;
#(
  parameter int unsigned DEPTH = 4
) (
  input  logic      clk,
  input  logic      rst_n,
  input  logic      push,
  input  dump_rec_t push_rec,
  input  logic      pop,
  output logic      head_valid,
  output dump_rec_t head_rec,
  output logic      full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  dump_rec_t            entry_q [DEPTH];
  logic [PTR_W-1:0]     write_q;
  logic [PTR_W-1:0]     read_q;
  logic [COUNT_W-1:0]   count_q;
  logic                 do_push;
  logic                 do_pop;

  assign head_valid = (count_q != '0);
  assign full       = (count_q == COUNT_W'(DEPTH));
  assign head_rec   = entry_q[read_q];
  assign do_push    = push && !full;
  assign do_pop     = pop && head_valid;

  // move the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) write_q <= (write_q == PTR_W'(DEPTH - 1)) ? '0 : write_q + 1'b1;
      if (do_pop) read_q <= (read_q == PTR_W'(DEPTH - 1)) ? '0 : read_q + 1'b1;
      count_q <= count_q + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // store records
  always_ff @(posedge clk) begin
    if (do_push) entry_q[write_q] <= push_rec;
  end

endmodule
