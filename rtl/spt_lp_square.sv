// Square of a magnitude in three stages

module spt_lp_square #(
    parameter int unsigned WIDTH = 30
) (
    input  logic               clk,
    input  logic [  WIDTH-1:0] x,
    output logic [2*WIDTH-1:0] square
);

  localparam int unsigned CHUNK_W = WIDTH / 3;
  localparam int unsigned PROD_W = 2 * CHUNK_W;
  localparam int unsigned SQUARE_W = 2 * WIDTH;

  logic [ CHUNK_W-1:0] chunk      [3];
  logic [  PROD_W-1:0] square_q   [3];
  logic [  PROD_W-1:0] cross_10_q;
  logic [  PROD_W-1:0] cross_21_q;
  logic [  PROD_W-1:0] cross_20_q;
  logic [SQUARE_W-1:0] diagonal;
  logic [SQUARE_W-1:0] outer;
  logic [SQUARE_W-1:0] inner;
  logic [SQUARE_W-1:0] carry_save;
  logic [SQUARE_W-1:0] carry_word;

  for (genvar c = 0; c < 3; c++) begin : g_chunk
    assign chunk[c] = x[c*CHUNK_W+:CHUNK_W];
  end

  // Six chunk products, each cross product once
  always_ff @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      square_q[c] <= PROD_W'(chunk[c]) * PROD_W'(chunk[c]);
    end
    cross_10_q <= PROD_W'(chunk[1]) * PROD_W'(chunk[0]);
    cross_21_q <= PROD_W'(chunk[2]) * PROD_W'(chunk[1]);
    cross_20_q <= PROD_W'(chunk[2]) * PROD_W'(chunk[0]);
  end

  // Squares side by side, the doubled cross products at their weights
  assign diagonal = {square_q[2], square_q[1], square_q[0]};
  assign outer = (SQUARE_W'(cross_10_q) << (CHUNK_W + 1))
               | (SQUARE_W'(cross_21_q) << (3 * CHUNK_W + 1));
  assign inner = SQUARE_W'(cross_20_q) << (2 * CHUNK_W + 1);

  // Reduce three words to two in front of the adder's first stage
  assign carry_save = diagonal ^ outer ^ inner;
  assign carry_word = ((diagonal & outer) | (diagonal & inner) | (outer & inner)) << 1;

  spt_lp_add #(
      .WIDTH(SQUARE_W)
  ) u_add (
      .clk(clk),
      .a  (carry_save),
      .b  (carry_word),
      .sum(square)
  );

endmodule
