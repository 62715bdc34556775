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
  logic [  PROD_W-1:0] product    [3] [3];
  logic [SQUARE_W-1:0] diagonal;
  logic [SQUARE_W-1:0] outer;
  logic [SQUARE_W-1:0] inner;
  logic [SQUARE_W-1:0] carry_save;
  logic [SQUARE_W-1:0] carry_word;

  for (genvar c = 0; c < 3; c++) begin : g_chunk
    assign chunk[c] = x[c*CHUNK_W+:CHUNK_W];
  end

  // Six chunk products, each cross product once
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        product[i][j] = PROD_W'(chunk[i]) * PROD_W'(chunk[j]);
      end
    end
  end

  // Squares side by side, the doubled cross products at their weights
  assign diagonal = {product[2][2], product[1][1], product[0][0]};
  assign outer = (SQUARE_W'(product[1][0]) << (CHUNK_W + 1))
               | (SQUARE_W'(product[2][1]) << (3 * CHUNK_W + 1));
  assign inner = SQUARE_W'(product[2][0]) << (2 * CHUNK_W + 1);

  // Reduce three words to two, then add them over two stages
  always_ff @(posedge clk) begin
    carry_save <= diagonal ^ outer ^ inner;
    carry_word <= ((diagonal & outer) | (diagonal & inner) | (outer & inner)) << 1;
  end

  spt_lp_add #(
      .WIDTH(SQUARE_W)
  ) u_add (
      .clk(clk),
      .a  (carry_save),
      .b  (carry_word),
      .sum(square)
  );

endmodule
