// Adder split over two stages

module spt_lp_add #(
    parameter int unsigned WIDTH = 64,
    parameter bit SUBTRACT = 1'b0
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned LOW_W = (WIDTH + 1) / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ WIDTH-1:0] addend;
  logic [   LOW_W:0] low_sum;
  logic [ LOW_W-1:0] low_q;
  logic              carry_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] addend_high_q;

  // Subtract as a plus the complement of b plus one
  assign addend  = SUBTRACT ? ~b : b;
  assign low_sum = {1'b0, a[LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]} + (LOW_W + 1)'(SUBTRACT);

  // Add the low halves and keep the carry
  always_ff @(posedge clk) begin
    low_q         <= low_sum[LOW_W-1:0];
    carry_q       <= low_sum[LOW_W];
    a_high_q      <= a[WIDTH-1:LOW_W];
    addend_high_q <= addend[WIDTH-1:LOW_W];
  end

  // Add the high halves with the carry
  always_ff @(posedge clk) begin
    sum <= {a_high_q + addend_high_q + HIGH_W'(carry_q), low_q};
  end

endmodule
