// Sample counter checks of spt_smp

module spt_smp_chk #(
    parameter int unsigned COUNT_W = 64
) (
    input logic clk,
    input logic rst_n,

    input logic               accept,
    input logic [COUNT_W-1:0] count_q,
    input logic               low_full_q
);

  localparam int unsigned HALF_W = COUNT_W / 2;

  // The carry flag follows the low half
  a_low_full :
  assert property (@(posedge clk) disable iff (!rst_n) low_full_q == (&count_q[HALF_W-1:0]));

  // Every accepted sample adds one, across the halves too
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> count_q == $past(
      count_q
  ) + COUNT_W'(1));

endmodule
