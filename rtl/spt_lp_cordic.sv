// Vectoring CORDIC, one vector a cycle

module spt_lp_cordic
  import spt_pkg::*;
#(
    parameter int unsigned ID_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic        [ ID_W-1:0] in_id,
    input logic signed [ACC_W-1:0] in_re,
    input logic signed [ACC_W-1:0] in_im,

    output logic                      out_valid,
    output logic        [   ID_W-1:0] out_id,
    output logic        [  MAG_W-1:0] out_mag,
    output logic signed [ANGLE_W-1:0] out_angle
);

  // Each iteration takes two stages, the low halves of x and y and then the high halves
  localparam int unsigned HALF_W = CORDIC_W / 2;
  localparam int unsigned STAGES = 2 * CORDIC_ITER + 1;
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(16'h8000);

  typedef struct packed {
    logic [HALF_W:0]           x_low;
    logic [HALF_W:0]           y_low;
    logic signed [HALF_W-1:0]  x_high;
    logic signed [HALF_W-1:0]  y_high;
    logic signed [ANGLE_W-1:0] z;
  } half_t;

  logic                       valid_q[       STAGES];
  logic        [    ID_W-1:0] id_q   [       STAGES];
  logic signed [CORDIC_W-1:0] x_q    [CORDIC_ITER+1];
  logic signed [CORDIC_W-1:0] y_q    [CORDIC_ITER+1];
  logic signed [ ANGLE_W-1:0] z_q    [CORDIC_ITER+1];
  half_t                      half_q [  CORDIC_ITER];

  logic signed [CORDIC_W-1:0] in_x;
  logic signed [CORDIC_W-1:0] in_y;

  // Scale by four, sign extended
  assign in_x = CORDIC_W'(in_re) <<< 2;
  assign in_y = CORDIC_W'(in_im) <<< 2;

  // Move valid and id along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    id_q[0] <= in_id;
    for (int s = 1; s < STAGES; s++) begin
      id_q[s] <= id_q[s-1];
    end
  end

  // Pre-rotate into the right half plane
  always_ff @(posedge clk) begin
    if (in_re < 0) begin
      x_q[0] <= -in_x;
      y_q[0] <= -in_y;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= in_x;
      y_q[0] <= in_y;
      z_q[0] <= '0;
    end
  end

  // Rotate towards y = 0. The sign of y steers some 80 bits, so the 32-bit sums are cut at
  // the half and the carries of the low halves finish in the next stage.
  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    logic                     down;
    logic        [HALF_W-1:0] x_low_shift;
    logic        [HALF_W-1:0] y_low_shift;
    logic                     high_down;
    logic signed [HALF_W-1:0] x_high_shift;
    logic signed [HALF_W-1:0] y_high_shift;

    // Low halves and the angle, with y >= 0 turning clockwise
    assign down    = !y_q[i][CORDIC_W-1];
    assign x_low_shift = HALF_W'(x_q[i] >>> i);
    assign y_low_shift = HALF_W'(y_q[i] >>> i);

    always_ff @(posedge clk) begin
      half_q[i].x_low <= {1'b0, x_q[i][HALF_W-1:0]}
                       + {1'b0, down ? y_low_shift : ~y_low_shift}
                       + (HALF_W + 1)'(!down);
      half_q[i].y_low <= {1'b0, y_q[i][HALF_W-1:0]}
                       + {1'b0, down ? ~x_low_shift : x_low_shift}
                       + (HALF_W + 1)'(down);
      half_q[i].x_high <= x_q[i][CORDIC_W-1:HALF_W];
      half_q[i].y_high <= y_q[i][CORDIC_W-1:HALF_W];
      half_q[i].z <= down ? z_q[i] + $signed(CORDIC_ATAN[i]) : z_q[i] - $signed(CORDIC_ATAN[i]);
    end

    // High halves, whose shifted operands come from the high halves alone
    assign high_down    = !half_q[i].y_high[HALF_W-1];
    assign x_high_shift = half_q[i].x_high >>> i;
    assign y_high_shift = half_q[i].y_high >>> i;

    always_ff @(posedge clk) begin
      x_q[i+1] <= {
        half_q[i].x_high + (high_down ? y_high_shift : ~y_high_shift)
            + HALF_W'(half_q[i].x_low[HALF_W]),
        half_q[i].x_low[HALF_W-1:0]
      };
      y_q[i+1] <= {
        half_q[i].y_high + (high_down ? ~x_high_shift : x_high_shift)
            + HALF_W'(half_q[i].y_low[HALF_W]),
        half_q[i].y_low[HALF_W-1:0]
      };
      z_q[i+1] <= half_q[i].z;
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_id    = id_q[STAGES-1];
  assign out_mag   = MAG_W'(x_q[CORDIC_ITER] >>> 2);
  assign out_angle = z_q[CORDIC_ITER];

endmodule
