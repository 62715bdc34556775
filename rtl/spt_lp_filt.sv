// Carrier and code loop filters with their state RAM

module spt_lp_filt
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                          in_valid,
    input logic        [  CHANNEL_W-1:0] in_channel,
    input logic                          in_first,
    input logic                          in_pilot,
    input logic signed [    ANGLE_W-1:0] in_theta,
    input logic signed [    ANGLE_W-1:0] in_phase_error,
    input logic signed [           15:0] in_disc,
    input logic                          in_hold,
    input logic signed [           31:0] in_carrier_rate,
    input coef_t                         in_coef        [NUM_COEF],
    input logic        [AID_SCALE_W-1:0] in_aid_scale,
    input logic        [           31:0] in_code_nominal,

    output logic               out_valid,
    output logic signed [31:0] out_carrier_rate,
    output logic        [31:0] out_code_rate
);

  // Outputs use bits 55:24 of the 64-bit states, so the top byte is not kept
  localparam int unsigned STATE_W = 56;
  localparam int unsigned RATE_SHIFT = 24;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned PART_W = 17;
  localparam int unsigned LATENCY = FILTER_LATENCY;
  localparam int unsigned WRITE_STAGE = 11;
  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);

  // Aiding product in 8x8 parts, summed by diagonals of equal weight, then by pairs
  localparam int unsigned RATE_BYTES = 4;
  localparam int unsigned SCALE_BYTES = AID_SCALE_W / 8;
  localparam int unsigned AID_PART_W = 17;
  localparam int unsigned AID_DIAGS = RATE_BYTES + SCALE_BYTES - 1;
  localparam int unsigned AID_DIAG_W = 19;
  localparam int unsigned AID_PAIRS = AID_DIAGS / 2;
  localparam int unsigned AID_PAIR_W = AID_DIAG_W + 8;
  localparam int unsigned AID_LOW_W = 11;
  localparam int unsigned AID_HIGH_W = 30;

  // Terms of the phase error and discriminator, then of the frequency error
  localparam int unsigned TERMS = 5;
  localparam int unsigned T_PLL1 = 0;
  localparam int unsigned T_PLL2 = 1;
  localparam int unsigned T_PLL3 = 2;
  localparam int unsigned T_DLL1 = 3;
  localparam int unsigned T_DLL2 = 4;
  localparam int unsigned T_FLL1 = 0;
  localparam int unsigned T_FLL2 = 1;

  typedef logic signed [STATE_W-1:0] state_word_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [PART_W-1:0] part_t;

  typedef struct packed {
    state_word_t               w2;
    state_word_t               w1;
    state_word_t               dll;
    logic signed [ANGLE_W-1:0] theta;
  } loop_state_t;

  // Mantissa times error in four 8x8 parts, only the high byte of the error signed
  typedef struct packed {
    part_t low_low;
    part_t high_low;
    part_t low_high;
    part_t high_high;
  } parts_t;

  function automatic parts_t split_product(input logic [15:0] mant, input logic [15:0] x);
    parts_t parts;
    parts.low_low   = $signed({1'b0, mant[7:0]}) * $signed({1'b0, x[7:0]});
    parts.high_low  = $signed({1'b0, mant[15:8]}) * $signed({1'b0, x[7:0]});
    parts.low_high  = $signed({1'b0, mant[7:0]}) * $signed(x[15:8]);
    parts.high_high = $signed({1'b0, mant[15:8]}) * $signed(x[15:8]);
    return parts;
  endfunction

  function automatic product_t join_parts(input parts_t parts);
    return product_t'($signed(parts.low_low)) + (product_t'($signed(parts.high_low)) <<< 8) +
        (product_t'($signed(parts.low_high)) <<< 8) + (product_t'($signed(parts.high_high)) <<< 16);
  endfunction

  logic                          valid_q         [   LATENCY];

  // Stage 1: inputs
  logic        [     ADDR_W-1:0] channel_1;
  logic                          first_1;
  logic                          pilot_1;
  logic signed [    ANGLE_W-1:0] theta_1;
  logic signed [    ANGLE_W-1:0] phase_error_1;
  logic signed [           15:0] disc_1;
  logic                          hold_q          [       1:9];
  logic                          fe_zero_1;
  logic signed [           31:0] carrier_rate_1;
  coef_t                         coef_1          [  NUM_COEF];
  logic        [AID_SCALE_W-1:0] aid_scale_1;
  logic        [           31:0] code_nominal_1;

  // Stages 2 to 5: errors, products and terms
  loop_state_t                   ram_rdata;
  logic signed [    ANGLE_W-1:0] theta_step;
  coef_t                         coef_sel        [     TERMS];
  logic signed [           15:0] error_sel       [     TERMS];
  parts_t                        parts_2         [     TERMS];
  logic        [            4:0] shift_2         [     TERMS];
  coef_t                         fll_coef_2      [         2];
  logic signed [    ANGLE_W-1:0] freq_error_2;
  product_t                      product_3       [     TERMS];
  logic        [            4:0] shift_3         [     TERMS];
  parts_t                        fll_parts_3     [         2];
  logic        [            4:0] fll_shift_3     [         2];
  state_word_t                   term_4          [     TERMS];
  product_t                      fll_product_4   [         2];
  logic        [            4:0] fll_shift_4     [         2];
  state_word_t                   fll_term_5      [         2];

  // Delay lines from stage 2
  state_word_t                   w1_q            [         6];
  state_word_t                   w2_q            [         8];
  state_word_t                   w2_base_7;
  state_word_t                   dll_q           [         3];
  logic signed [    ANGLE_W-1:0] theta_q         [        10];
  logic        [     ADDR_W-1:0] channel_q       [        10];
  logic        [AID_SCALE_W-1:0] aid_scale_q     [        12];
  logic        [           31:0] code_nominal_q  [         7];
  state_word_t                   pll1_term_q     [         7];
  state_word_t                   pll2_term_5;
  state_word_t                   pll3_term_5;
  state_word_t                   dll1_term_q     [         2];

  // Sums, each ready two cycles after its operands
  state_word_t                   phase_sum_7;
  state_word_t                   rate_sum_7;
  state_word_t                   dll_next_6;
  state_word_t                   dll_sum_8;
  state_word_t                   w2_next_9;
  state_word_t                   w1_part_9;
  state_word_t                   w1_next_11;
  state_word_t                   carrier_sum_13;
  state_word_t                   w2_next_q       [         2];
  state_word_t                   dll_next_q      [         5];

  // Code rate and carrier aiding
  logic        [           31:0] code_base_q     [         9];
  logic signed [           31:0] carrier_rate_13;
  logic signed [           31:0] carrier_rate_q  [         4];
  logic signed [ AID_PART_W-1:0] aid_part_14     [RATE_BYTES] [SCALE_BYTES];
  logic signed [ AID_DIAG_W-1:0] aid_diag        [ AID_DIAGS];
  logic signed [ AID_DIAG_W-1:0] aid_diag_15     [ AID_DIAGS];
  logic signed [ AID_PAIR_W-1:0] aid_pair_16     [ AID_PAIRS];
  logic        [  AID_LOW_W-1:0] aid_low_17;
  logic        [ AID_HIGH_W-1:0] aid_high_17;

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

  // Register the inputs while the state is read
  always_ff @(posedge clk) begin
    channel_1     <= ADDR_W'(in_channel);
    first_1       <= in_first;
    pilot_1       <= in_pilot;
    theta_1       <= in_theta;
    phase_error_1 <= in_hold ? '0 : in_phase_error;
    disc_1        <= in_disc;
    hold_q[1]     <= in_hold;
    fe_zero_1     <= in_first || in_hold;
    for (int s = 2; s <= 9; s++) begin
      hold_q[s] <= hold_q[s-1];
    end
    carrier_rate_1 <= in_carrier_rate;
    coef_1         <= in_coef;
    aid_scale_1    <= in_aid_scale;
    code_nominal_1 <= in_code_nominal;
  end

  // Take the state or its first-dump values, the frequency error and the first parts
  assign theta_step = theta_1 - ram_rdata.theta;

  always_comb begin
    coef_sel[T_PLL1]  = coef_1[COEF_PLL_K1];
    coef_sel[T_PLL2]  = coef_1[COEF_PLL_K2];
    coef_sel[T_PLL3]  = coef_1[COEF_PLL_K3];
    coef_sel[T_DLL1]  = coef_1[COEF_DLL_K1];
    coef_sel[T_DLL2]  = coef_1[COEF_DLL_K2];
    error_sel[T_PLL1] = phase_error_1;
    error_sel[T_PLL2] = phase_error_1;
    error_sel[T_PLL3] = phase_error_1;
    error_sel[T_DLL1] = disc_1;
    error_sel[T_DLL2] = disc_1;
  end

  always_ff @(posedge clk) begin
    if (first_1) begin
      w1_q[0]  <= state_word_t'(carrier_rate_1) <<< RATE_SHIFT;
      w2_q[0]  <= '0;
      dll_q[0] <= '0;
    end else begin
      w1_q[0]  <= ram_rdata.w1;
      w2_q[0]  <= ram_rdata.w2;
      dll_q[0] <= ram_rdata.dll;
    end
    freq_error_2 <= fe_zero_1 ? '0 : pilot_1 ? theta_step : costas_wrap(theta_step);
    for (int t = 0; t < TERMS; t++) begin
      parts_2[t] <= split_product(coef_sel[t].mant, error_sel[t]);
      shift_2[t] <= coef_sel[t].shift;
    end
    for (int s = 1; s < 6; s++) begin
      w1_q[s] <= w1_q[s-1];
    end
    for (int s = 1; s < 8; s++) begin
      w2_q[s] <= w2_q[s-1];
    end
    w2_base_7 <= hold_q[6] ? '0 : w2_q[4];
    for (int s = 1; s < 3; s++) begin
      dll_q[s] <= dll_q[s-1];
    end
    fll_coef_2[T_FLL1] <= coef_1[COEF_FLL_K1];
    fll_coef_2[T_FLL2] <= coef_1[COEF_FLL_K2];
  end

  // Join the parts, start the frequency products
  always_ff @(posedge clk) begin
    for (int t = 0; t < TERMS; t++) begin
      product_3[t] <= join_parts(parts_2[t]);
      shift_3[t]   <= shift_2[t];
    end
    for (int f = 0; f < 2; f++) begin
      fll_parts_3[f] <= split_product(fll_coef_2[f].mant, freq_error_2);
      fll_shift_3[f] <= fll_coef_2[f].shift;
    end
  end

  // Shift the terms, (m * x) << s
  always_ff @(posedge clk) begin
    for (int t = 0; t < TERMS; t++) begin
      term_4[t] <= state_word_t'(product_3[t]) <<< shift_3[t];
    end
    for (int f = 0; f < 2; f++) begin
      fll_product_4[f] <= join_parts(fll_parts_3[f]);
      fll_shift_4[f]   <= fll_shift_3[f];
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < 2; f++) begin
      fll_term_5[f] <= state_word_t'(fll_product_4[f]) <<< fll_shift_4[f];
    end
    pll2_term_5 <= term_4[T_PLL2];
    pll3_term_5 <= term_4[T_PLL3];
  end

  // Carry the state and the inputs along
  always_ff @(posedge clk) begin
    theta_q[0]   <= theta_1;
    channel_q[0] <= channel_1;
    for (int s = 1; s < 10; s++) begin
      theta_q[s]   <= theta_q[s-1];
      channel_q[s] <= channel_q[s-1];
    end
    aid_scale_q[0] <= aid_scale_1;
    for (int s = 1; s < 12; s++) begin
      aid_scale_q[s] <= aid_scale_q[s-1];
    end
    code_nominal_q[0] <= code_nominal_1;
    for (int s = 1; s < 7; s++) begin
      code_nominal_q[s] <= code_nominal_q[s-1];
    end
    pll1_term_q[0] <= term_4[T_PLL1];
    for (int s = 1; s < 7; s++) begin
      pll1_term_q[s] <= pll1_term_q[s-1];
    end
    dll1_term_q[0] <= term_4[T_DLL1];
    dll1_term_q[1] <= dll1_term_q[0];
    w2_next_q[0]   <= hold_q[9] ? w2_q[7] : w2_next_9;
    w2_next_q[1]   <= w2_next_q[0];
    dll_next_q[0]  <= dll_next_6;
    for (int s = 1; s < 5; s++) begin
      dll_next_q[s] <= dll_next_q[s-1];
    end
  end

  // dll = dll + T(DLL_K2, D), then dll + T(DLL_K1, D); a recovery holds the state
  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_dll_next (
      .clk(clk),
      .a  (dll_q[2]),
      .b  (hold_q[4] ? '0 : term_4[T_DLL2]),
      .sum(dll_next_6)
  );

  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_dll_sum (
      .clk(clk),
      .a  (dll_next_6),
      .b  (dll1_term_q[1]),
      .sum(dll_sum_8)
  );

  // Phase and frequency terms of w2 and of w1
  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_phase_sum (
      .clk(clk),
      .a  (pll3_term_5),
      .b  (fll_term_5[T_FLL2]),
      .sum(phase_sum_7)
  );

  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_rate_sum (
      .clk(clk),
      .a  (pll2_term_5),
      .b  (fll_term_5[T_FLL1]),
      .sum(rate_sum_7)
  );

  // w2 = w2 + T(PLL_K3, pe) + T(FLL_K2, fe). A recovery holds w1 and w2: the errors are zero,
  // w2 is left out of the sum so that w1 keeps its value, and the state keeps the old w2.
  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_w2_next (
      .clk(clk),
      .a  (w2_base_7),
      .b  (phase_sum_7),
      .sum(w2_next_9)
  );

  // w1 = w1 + w2 + T(PLL_K2, pe) + T(FLL_K1, fe)
  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_w1_part (
      .clk(clk),
      .a  (w1_q[5]),
      .b  (rate_sum_7),
      .sum(w1_part_9)
  );

  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_w1_next (
      .clk(clk),
      .a  (w1_part_9),
      .b  (w2_next_9),
      .sum(w1_next_11)
  );

  // crate = (w1 + T(PLL_K1, pe)) >>> 24
  spt_lp_add #(
      .WIDTH(STATE_W)
  ) u_carrier_sum (
      .clk(clk),
      .a  (w1_next_11),
      .b  (pll1_term_q[6]),
      .sum(carrier_sum_13)
  );

  assign carrier_rate_13 = 32'(carrier_sum_13 >>> RATE_SHIFT);

  // Start the code rate from the nominal rate and the code loop, which a recovery leaves out
  always_ff @(posedge clk) begin
    code_base_q[0] <= code_nominal_q[6] + (hold_q[8] ? '0 : 32'(dll_sum_8 >>> RATE_SHIFT));
    for (int s = 1; s < 9; s++) begin
      code_base_q[s] <= code_base_q[s-1];
    end
  end

  // Multiply the carrier rate by the aiding scale in 8x8 parts, the top rate byte signed
  always_ff @(posedge clk) begin
    for (int r = 0; r < RATE_BYTES; r++) begin
      for (int a = 0; a < SCALE_BYTES; a++) begin
        if (r == RATE_BYTES - 1) begin
          aid_part_14[r][a] <= $signed(carrier_rate_13[r*8+:8]) *
              $signed({1'b0, aid_scale_q[11][a*8+:8]});
        end else begin
          aid_part_14[r][a] <= $signed({1'b0, carrier_rate_13[r*8+:8]}) *
              $signed({1'b0, aid_scale_q[11][a*8+:8]});
        end
      end
    end
    carrier_rate_q[0] <= carrier_rate_13;
    for (int s = 1; s < 4; s++) begin
      carrier_rate_q[s] <= carrier_rate_q[s-1];
    end
  end

  // Sum the parts of equal weight, at most three to a diagonal
  always_comb begin
    for (int d = 0; d < AID_DIAGS; d++) begin
      aid_diag[d] = '0;
      for (int r = 0; r < RATE_BYTES; r++) begin
        for (int a = 0; a < SCALE_BYTES; a++) begin
          if (r + a == d) begin
            aid_diag[d] = aid_diag[d] + AID_DIAG_W'(aid_part_14[r][a]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    aid_diag_15 <= aid_diag;
  end

  // Join neighbouring diagonals, weights 2^0, 2^16 and 2^32
  always_ff @(posedge clk) begin
    for (int p = 0; p < AID_PAIRS; p++) begin
      aid_pair_16[p] <= AID_PAIR_W'(aid_diag_15[2*p]) + (AID_PAIR_W'(aid_diag_15[2*p+1]) <<< 8);
    end
  end

  // Bits 25:16 of the product with their carry, and the product above bit 26 without it
  always_ff @(posedge clk) begin
    aid_low_17  <= AID_LOW_W'(aid_pair_16[0][24:16]) + AID_LOW_W'(aid_pair_16[1][9:0]);
    aid_high_17 <= AID_HIGH_W'(aid_pair_16[1] >>> 10) + (AID_HIGH_W'(aid_pair_16[2]) << 6);
  end

  // Add the aiding, bits 55:24 of the product
  always_ff @(posedge clk) begin
    out_carrier_rate <= carrier_rate_q[3];
    out_code_rate <= code_base_q[8] + {aid_high_17, aid_low_17[9:8]}
        + (32'(aid_low_17[AID_LOW_W-1]) << 2);
  end

  assign out_valid = valid_q[LATENCY-1];

  spt_ram_sp #(
      .WIDTH($bits(loop_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .en   (in_valid || valid_q[WRITE_STAGE-1]),
      .we   (valid_q[WRITE_STAGE-1]),
      .addr (valid_q[WRITE_STAGE-1] ? channel_q[WRITE_STAGE-2] : ADDR_W'(in_channel)),
      .wdata({w2_next_q[1], w1_next_11, dll_next_q[4], theta_q[WRITE_STAGE-2]}),
      .rdata(ram_rdata)
  );

endmodule
