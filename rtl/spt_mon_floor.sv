// Noise floor of a dump, (nsamp * power_ref * 114) >> 17

module spt_mon_floor
  import spt_pkg::*;
  import spt_lp_pkg::*;
(
    input  logic                     clk,
    input  logic [      NSAMP_W-1:0] nsamp,
    input  logic [      POWER_W-1:0] power_ref,
    output logic [NOISE_FLOOR_W-1:0] floor_8
);

  localparam int unsigned PROD_W = NSAMP_W + POWER_W;
  localparam int unsigned FULL_W = PROD_W + 7;

  logic [      23:0] part_a_1;
  logic [      23:0] part_b_1;
  logic [      25:0] part_c_1;
  logic [      23:0] part_d_1;
  logic [      17:0] part_e_1;
  logic [      31:0] part_ab_2;
  logic [      26:0] part_cd_2;
  logic [      17:0] part_e_2;
  logic [PROD_W-1:0] prod_4;
  logic [PROD_W-1:0] prod_q    [5:6];
  logic [FULL_W-1:0] part_6;
  logic [FULL_W-1:0] full_8;

  // Multiply the sample count by the power in 16x8 parts
  always_ff @(posedge clk) begin
    part_a_1 <= nsamp[15:0] * power_ref[7:0];
    part_b_1 <= nsamp[15:0] * power_ref[15:8];
    part_c_1 <= nsamp[15:0] * power_ref[POWER_W-1:16];
    part_d_1 <= nsamp[NSAMP_W-1:16] * power_ref[15:0];
    part_e_1 <= nsamp[NSAMP_W-1:16] * power_ref[POWER_W-1:16];
  end

  always_ff @(posedge clk) begin
    part_ab_2 <= 32'(part_a_1) + (32'(part_b_1) << 8);
    part_cd_2 <= 27'(part_c_1) + 27'(part_d_1);
    part_e_2  <= part_e_1;
  end

  // nsamp * power_ref
  spt_lp_add #(
      .WIDTH(PROD_W)
  ) u_prod (
      .clk(clk),
      .a  ({part_e_2, part_ab_2}),
      .b  (PROD_W'(part_cd_2) << 16),
      .sum(prod_4)
  );

  // Times 114, as 128 + 2 - 16, then the shift
  spt_lp_add #(
      .WIDTH(FULL_W)
  ) u_part (
      .clk(clk),
      .a  (FULL_W'(prod_4) << 7),
      .b  (FULL_W'(prod_4) << 1),
      .sum(part_6)
  );

  always_ff @(posedge clk) begin
    prod_q[5] <= prod_4;
    prod_q[6] <= prod_q[5];
  end

  spt_lp_add #(
      .WIDTH   (FULL_W),
      .SUBTRACT(1'b1)
  ) u_full (
      .clk(clk),
      .a  (part_6),
      .b  (FULL_W'(prod_q[6]) << 4),
      .sum(full_8)
  );

  assign floor_8 = NOISE_FLOOR_W'(full_8 >> NOISE_SHIFT);

endmodule
