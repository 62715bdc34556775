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

  localparam int unsigned STAGES = CORDIC_ITER + 1;
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(16'h8000);

  logic                       valid_q[STAGES];
  logic        [    ID_W-1:0] id_q   [STAGES];
  logic signed [CORDIC_W-1:0] x_q    [STAGES];
  logic signed [CORDIC_W-1:0] y_q    [STAGES];
  logic signed [ ANGLE_W-1:0] z_q    [STAGES];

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

  always_ff @(posedge clk) begin
    // Pre-rotate into the right half plane
    if (in_re < 0) begin
      x_q[0] <= -in_x;
      y_q[0] <= -in_y;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= in_x;
      y_q[0] <= in_y;
      z_q[0] <= '0;
    end

    // Rotate towards y = 0, one iteration a stage
    for (int i = 0; i < CORDIC_ITER; i++) begin
      if (y_q[i] >= 0) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + $signed(CORDIC_ATAN[i]);
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - $signed(CORDIC_ATAN[i]);
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_id    = id_q[STAGES-1];
  assign out_mag   = MAG_W'(x_q[STAGES-1] >>> 2);
  assign out_angle = z_q[STAGES-1];

endmodule
