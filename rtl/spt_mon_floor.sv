// Noise floor of a dump, (nsamp * power_ref * 114 * NBW) >> 29

module spt_mon_floor
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned ID_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [   ID_W-1:0] in_id,
    input logic [NSAMP_W-1:0] in_nsamp,
    input logic [POWER_W-1:0] in_power_ref,
    input logic [  NBW_W-1:0] in_nbw,

    output logic                     out_valid,
    output logic [         ID_W-1:0] out_id,
    output logic [NOISE_FLOOR_W-1:0] out_floor
);

  // Two factors first, nsamp * NBW and power_ref * 114, then their product in 8x8 parts
  localparam int unsigned NSAMP_BYTES = NSAMP_W / 8;
  localparam int unsigned NBW_PART_W = 8 + NBW_W;
  localparam int unsigned SCALED_W = NSAMP_W + NBW_W;
  localparam int unsigned GAIN_W = POWER_W + NOISE_GAIN_W;
  localparam int unsigned SCALED_BYTES = (SCALED_W + 7) / 8;
  localparam int unsigned GAIN_BYTES = (GAIN_W + 7) / 8;
  localparam int unsigned SCALED_WIDE_W = 8 * SCALED_BYTES;
  localparam int unsigned GAIN_WIDE_W = 8 * GAIN_BYTES;
  localparam int unsigned PART_W = 16;
  localparam int unsigned DIAGS = SCALED_BYTES + GAIN_BYTES - 1;
  localparam int unsigned DIAG_W = PART_W + $clog2(SCALED_BYTES + 1);
  localparam int unsigned PAIRS = (DIAGS + 1) / 2;
  localparam int unsigned DIAG_SLOTS = 2 * PAIRS;
  localparam int unsigned PAIR_W = DIAG_W + 9;
  localparam int unsigned PROD_W = NOISE_PRODUCT_W;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned SUM_W = PROD_W - LOW_W;
  localparam int unsigned LATENCY = 9;

  logic                     valid_q     [     LATENCY];
  logic [         ID_W-1:0] id_q        [     LATENCY];
  logic [      NSAMP_W-1:0] nsamp;
  logic [      POWER_W-1:0] power_ref;
  logic [        NBW_W-1:0] nbw;
  logic [   NBW_PART_W-1:0] nbw_part_1  [ NSAMP_BYTES];
  logic [       GAIN_W-1:0] gain_1;
  logic [     SCALED_W-1:0] scaled_2;
  logic [       GAIN_W-1:0] gain_2;
  logic [SCALED_WIDE_W-1:0] scaled_wide;
  logic [  GAIN_WIDE_W-1:0] gain_wide;
  logic [       PART_W-1:0] part_3      [SCALED_BYTES] [GAIN_BYTES];
  logic [       DIAG_W-1:0] diag        [  DIAG_SLOTS];
  logic [       DIAG_W-1:0] diag_4      [  DIAG_SLOTS];
  logic [       PAIR_W-1:0] pair_5      [       PAIRS];
  logic [       PROD_W-1:0] even_word;
  logic [       PROD_W-1:0] odd_word;
  logic                     unused_low;
  logic [        SUM_W-1:0] sum_7;

  // Carry the valid and the identifier alongside
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < LATENCY; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    id_q[0] <= in_id;
    for (int s = 1; s < LATENCY; s++) begin
      id_q[s] <= id_q[s-1];
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_id    = id_q[LATENCY-1];

  // Register the operands, which come from a slot and a RAM
  always_ff @(posedge clk) begin
    nsamp     <= in_nsamp;
    power_ref <= in_power_ref;
    nbw       <= in_nbw;
  end

  // Scale the sample count by NBW in 8x16 parts, the power by 128 + 2 - 16
  always_ff @(posedge clk) begin
    for (int n = 0; n < NSAMP_BYTES; n++) begin
      nbw_part_1[n] <= NBW_PART_W'(nsamp[n*8+:8]) * NBW_PART_W'(nbw);
    end
    gain_1 <= (GAIN_W'(power_ref) << 7) + (GAIN_W'(power_ref) << 1) - (GAIN_W'(power_ref) << 4);
  end

  // Join the parts of the scaled count
  always_ff @(posedge clk) begin
    scaled_2 <= SCALED_W'(nbw_part_1[0]) + (SCALED_W'(nbw_part_1[1]) << 8)
              + (SCALED_W'(nbw_part_1[2]) << 16);
    gain_2 <= gain_1;
  end

  // Multiply the two factors in 8x8 parts
  assign scaled_wide = SCALED_WIDE_W'(scaled_2);
  assign gain_wide   = GAIN_WIDE_W'(gain_2);

  always_ff @(posedge clk) begin
    for (int a = 0; a < SCALED_BYTES; a++) begin
      for (int b = 0; b < GAIN_BYTES; b++) begin
        part_3[a][b] <= PART_W'(scaled_wide[a*8+:8]) * PART_W'(gain_wide[b*8+:8]);
      end
    end
  end

  // Sum the parts of equal weight, at most five to a diagonal
  always_comb begin
    for (int d = 0; d < DIAG_SLOTS; d++) begin
      diag[d] = '0;
      for (int a = 0; a < SCALED_BYTES; a++) begin
        for (int b = 0; b < GAIN_BYTES; b++) begin
          if (a + b == d) begin
            diag[d] = diag[d] + DIAG_W'(part_3[a][b]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    diag_4 <= diag;
  end

  // Join neighbouring diagonals, at weights 2^(16k)
  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      pair_5[k] <= PAIR_W'(diag_4[2*k]) + (PAIR_W'(diag_4[2*k+1]) << 8);
    end
  end

  // Even and odd pairs do not overlap, so two words carry the whole product
  always_comb begin
    even_word = '0;
    odd_word  = '0;
    for (int k = 0; k < PAIRS; k++) begin
      if (k % 2 == 0) begin
        even_word = even_word | (PROD_W'(pair_5[k]) << (16 * k));
      end else begin
        odd_word = odd_word | (PROD_W'(pair_5[k]) << (16 * k));
      end
    end
  end

  // The odd word is zero below bit 16, so those bits of the product never carry and stay out of
  // the adder
  assign unused_low = ^{even_word[LOW_W-1:0], odd_word[LOW_W-1:0]};

  spt_lp_add #(
      .WIDTH(SUM_W)
  ) u_prod (
      .clk(clk),
      .a  (even_word[PROD_W-1:LOW_W]),
      .b  (odd_word[PROD_W-1:LOW_W]),
      .sum(sum_7)
  );

  // Take the floor
  always_ff @(posedge clk) begin
    out_floor <= NOISE_FLOOR_W'(sum_7 >> (NOISE_FLOOR_SHIFT - LOW_W));
  end

endmodule
