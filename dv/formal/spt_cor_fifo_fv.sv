// Formal harness of the dump FIFO

module spt_cor_fifo_fv
  import spt_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned LANES = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_first,
    input logic [LANES-1:0] first_lanes,
    input logic             push_second,
    input logic [LANES-1:0] second_lanes,
    input logic             pop,
    input logic             pick_first,
    input logic             pick_second
);

  localparam int unsigned STRIDE = $bits(dump_rec_t) / LANES;

  logic      start_q = 1'b1;
  dump_rec_t first_rec;
  dump_rec_t second_rec;
  logic      head_valid;
  dump_rec_t head_rec;
  logic      room;

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start : assume property (@(posedge clk) !start_q || !rst_n);

  // Spread the free bits over the record
  always_comb begin
    first_rec  = '0;
    second_rec = '0;
    for (int i = 0; i < LANES; i++) begin
      first_rec[i*STRIDE]  = first_lanes[i];
      second_rec[i*STRIDE] = second_lanes[i];
    end
  end

  spt_cor_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (push_first),
      .first_rec  (first_rec),
      .push_second(push_second),
      .second_rec (second_rec),
      .pop        (pop),
      .head_valid (head_valid),
      .head_rec   (head_rec),
      .room       (room)
  );

  spt_cor_fifo_props #(
      .DEPTH(DEPTH)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (push_first),
      .first_rec  (first_rec),
      .push_second(push_second),
      .second_rec (second_rec),
      .pop        (pop),
      .head_valid (head_valid),
      .head_rec   (head_rec),
      .room       (room),
      .pick_first (pick_first),
      .pick_second(pick_second)
  );

endmodule
