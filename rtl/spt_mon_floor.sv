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

  // nsamp * power_ref in 8x8 parts, summed by diagonals of equal weight, then by pairs
  localparam int unsigned NSAMP_BYTES = NSAMP_W / 8;
  localparam int unsigned POWER_BYTES = (POWER_W + 7) / 8;
  localparam int unsigned POWER_WIDE_W = 8 * POWER_BYTES;
  localparam int unsigned PART_W = 16;
  localparam int unsigned DIAGS = NSAMP_BYTES + POWER_BYTES - 1;
  localparam int unsigned DIAG_W = PART_W + 2;
  localparam int unsigned PAIRS = DIAGS / 2;
  localparam int unsigned PAIR_W = DIAG_W + 8;
  localparam int unsigned PROD_W = NSAMP_W + POWER_W;
  localparam int unsigned FULL_W = PROD_W + 7;

  logic [POWER_WIDE_W-1:0] power_wide;
  logic [      PART_W-1:0] part_1     [NSAMP_BYTES] [POWER_BYTES];
  logic [      DIAG_W-1:0] diag       [      DIAGS];
  logic [      DIAG_W-1:0] diag_2     [      DIAGS];
  logic [      PAIR_W-1:0] pair_3     [      PAIRS];
  logic [      PROD_W-1:0] pair_low;
  logic [      PROD_W-1:0] pair_mid;
  logic [      PROD_W-1:0] pair_high;
  logic [      PROD_W-1:0] prod_save;
  logic [      PROD_W-1:0] prod_carry;
  logic [      PROD_W-1:0] prod_5;
  logic [      FULL_W-1:0] times_128;
  logic [      FULL_W-1:0] times_2;
  logic [      FULL_W-1:0] minus_16;
  logic [      FULL_W-1:0] full_save;
  logic [      FULL_W-1:0] full_carry;
  logic [      FULL_W-1:0] full_7;

  assign power_wide = POWER_WIDE_W'(power_ref);

  // Multiply the sample count by the power in 8x8 parts
  always_ff @(posedge clk) begin
    for (int n = 0; n < NSAMP_BYTES; n++) begin
      for (int p = 0; p < POWER_BYTES; p++) begin
        part_1[n][p] <= PART_W'(nsamp[n*8+:8]) * PART_W'(power_wide[p*8+:8]);
      end
    end
  end

  // Sum the parts of equal weight, at most three to a diagonal
  always_comb begin
    for (int d = 0; d < DIAGS; d++) begin
      diag[d] = '0;
      for (int n = 0; n < NSAMP_BYTES; n++) begin
        for (int p = 0; p < POWER_BYTES; p++) begin
          if (n + p == d) begin
            diag[d] = diag[d] + DIAG_W'(part_1[n][p]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    diag_2 <= diag;
  end

  // Join neighbouring diagonals, weights 2^0, 2^16 and 2^32
  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      pair_3[k] <= PAIR_W'(diag_2[2*k]) + (PAIR_W'(diag_2[2*k+1]) << 8);
    end
  end

  // Reduce the three pairs to two words, then add them over two stages
  assign pair_low = PROD_W'(pair_3[0]);
  assign pair_mid = PROD_W'(pair_3[1]) << 16;
  assign pair_high = PROD_W'(pair_3[2]) << 32;
  assign prod_save = pair_low ^ pair_mid ^ pair_high;
  assign prod_carry = ((pair_low & pair_mid) | (pair_low & pair_high) | (pair_mid & pair_high)) << 1;

  spt_lp_add #(
      .WIDTH(PROD_W)
  ) u_prod (
      .clk(clk),
      .a  (prod_save),
      .b  (prod_carry),
      .sum(prod_5)
  );

  // Times 114 as 128 + 2 - 16. The carry word has a free bit 0, which takes the one that
  // completes the negation of the third word.
  assign times_128 = FULL_W'(prod_5) << 7;
  assign times_2 = FULL_W'(prod_5) << 1;
  assign minus_16 = ~(FULL_W'(prod_5) << 4);
  assign full_save = times_128 ^ times_2 ^ minus_16;
  assign full_carry = (((times_128 & times_2) | (times_128 & minus_16) | (times_2 & minus_16)) << 1)
                    | FULL_W'(1);

  spt_lp_add #(
      .WIDTH(FULL_W)
  ) u_full (
      .clk(clk),
      .a  (full_save),
      .b  (full_carry),
      .sum(full_7)
  );

  // Take the floor
  always_ff @(posedge clk) begin
    floor_8 <= NOISE_FLOOR_W'(full_7 >> NOISE_SHIFT);
  end

endmodule
