// Twiddle of one stage from its index, four cycles later

module spt_acq_fft_twiddle
  import spt_acq_pkg::*;
  import spt_acq_twiddle_pkg::*;
#(
    parameter int unsigned SPAN_LOG  = 2,
    parameter int unsigned LOG_L_MAX = 16
) (
    input logic clk,

    input logic [LOG_L_MAX-1:0] index,

    output logic signed [TWIDDLE_W-1:0] twiddle_re,
    output logic signed [TWIDDLE_W-1:0] twiddle_im
);

  localparam int unsigned EXP_W = 16;
  localparam int unsigned PART_W = SPAN_LOG + 2;
  localparam int unsigned FINE_W = 8;
  localparam int unsigned COARSE_W = EXP_W - FINE_W;
  localparam int unsigned PRODUCT_W = 2 * TABLE_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 2;

  // Spans below 2^8 give exponents that are multiples of 256, so F is never needed
  localparam bit COARSE_ONLY = (SPAN_LOG + FINE_W <= 14);

  logic [SPAN_LOG-1:0] position;
  logic high_bit;
  logic low_bit;
  logic [1:0] factor;
  logic [PART_W-1:0] multiple;
  logic [EXP_W-1:0] exponent_q;
  logic [COARSE_W-1:0] coarse_index;
  logic [FINE_W-1:0] fine_index;

  // Form e = n3 (k1 + 2 k2) 2^(14 - x), k1 being 0 above the longest transform
  assign position = index[SPAN_LOG-1:0];
  assign low_bit  = index[SPAN_LOG];
  if (SPAN_LOG + 1 < LOG_L_MAX) begin : g_high
    assign high_bit = index[SPAN_LOG+1];
  end else begin : g_no_high
    assign high_bit = 1'b0;
  end
  assign factor = {low_bit, high_bit};

  always_comb begin
    case (factor)
      2'd0: multiple = '0;
      2'd1: multiple = PART_W'(position);
      2'd2: multiple = PART_W'(position) << 1;
      default: multiple = PART_W'(position) + (PART_W'(position) << 1);
    endcase
  end

  always_ff @(posedge clk) begin
    exponent_q <= EXP_W'(multiple) << (14 - SPAN_LOG);
  end

  assign coarse_index = exponent_q[EXP_W-1:FINE_W];
  assign fine_index   = exponent_q[FINE_W-1:0];

  if (COARSE_ONLY) begin : g_direct

    logic [2*DIRECT_W-1:0] direct_q[3];

    // Look up the rounded twiddle and match the product path's delay
    always_ff @(posedge clk) begin
      direct_q[0] <= DIRECT_TABLE[coarse_index];
      direct_q[1] <= direct_q[0];
      direct_q[2] <= direct_q[1];
    end

    assign twiddle_re = direct_q[2][2*DIRECT_W-1:DIRECT_W];
    assign twiddle_im = direct_q[2][DIRECT_W-1:0];

    logic unused_fine;
    assign unused_fine = ^fine_index;

  end else begin : g_product

    logic [2*TABLE_W-1:0] coarse_q;
    logic [2*TABLE_W-1:0] fine_q;
    logic signed [TABLE_W-1:0] coarse_re;
    logic signed [TABLE_W-1:0] coarse_im;
    logic signed [TABLE_W-1:0] fine_re;
    logic signed [TABLE_W-1:0] fine_im;
    logic signed [PRODUCT_W-1:0] re_re_q;
    logic signed [PRODUCT_W-1:0] im_im_q;
    logic signed [PRODUCT_W-1:0] re_im_q;
    logic signed [PRODUCT_W-1:0] im_re_q;
    logic signed [PAIR_W-1:0] pair_re;
    logic signed [PAIR_W-1:0] pair_im;
    logic signed [TWIDDLE_W-1:0] rounded_re;
    logic signed [TWIDDLE_W-1:0] rounded_im;
    logic signed [TWIDDLE_W-1:0] twiddle_re_q;
    logic signed [TWIDDLE_W-1:0] twiddle_im_q;

    // Look up C and F
    always_ff @(posedge clk) begin
      coarse_q <= COARSE_TABLE[coarse_index];
      fine_q   <= FINE_TABLE[fine_index];
    end

    assign coarse_re = coarse_q[2*TABLE_W-1:TABLE_W];
    assign coarse_im = coarse_q[TABLE_W-1:0];
    assign fine_re   = fine_q[2*TABLE_W-1:TABLE_W];
    assign fine_im   = fine_q[TABLE_W-1:0];

    // Multiply the parts
    always_ff @(posedge clk) begin
      re_re_q <= coarse_re * fine_re;
      im_im_q <= coarse_im * fine_im;
      re_im_q <= coarse_re * fine_im;
      im_re_q <= coarse_im * fine_re;
    end

    // Combine and round to 2^13 scale
    assign pair_re = PAIR_W'(re_re_q) - PAIR_W'(im_im_q);
    assign pair_im = PAIR_W'(re_im_q) + PAIR_W'(im_re_q);
    assign rounded_re = TWIDDLE_W'((pair_re + PAIR_W'(65536)) >>> 17);
    assign rounded_im = TWIDDLE_W'((pair_im + PAIR_W'(65536)) >>> 17);

    always_ff @(posedge clk) begin
      twiddle_re_q <= rounded_re;
      twiddle_im_q <= rounded_im;
    end

    assign twiddle_re = twiddle_re_q;
    assign twiddle_im = twiddle_im_q;

  end

endmodule
