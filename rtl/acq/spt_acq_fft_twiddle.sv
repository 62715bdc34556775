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
  localparam int unsigned PAIR_W = 2 * TABLE_W + 2;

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

    // Multiply C by Fre - 2^15 and by Fim, and add C 2^15 back as a shift. Over the table
    // Fre is 32,758 to 32,768 and Fim is -801 to 0, so the low bits of an entry hold both
    // exactly. C is split in bytes to keep each product short.
    localparam int unsigned OFFSET_W = 5;
    localparam int unsigned SINE_W = 11;
    localparam int unsigned LOW_W = 8;
    localparam int unsigned HIGH_W = TABLE_W - LOW_W;
    localparam int unsigned OFFSET_PRODUCT_W = HIGH_W + OFFSET_W;
    localparam int unsigned SINE_PRODUCT_W = HIGH_W + SINE_W;
    localparam int unsigned SCALE_LOG = 15;

    // Parts of C times one part of F
    typedef struct packed {
      logic signed [OFFSET_PRODUCT_W-1:0] high_offset;
      logic signed [OFFSET_PRODUCT_W-1:0] low_offset;
      logic signed [SINE_PRODUCT_W-1:0]   high_sine;
      logic signed [SINE_PRODUCT_W-1:0]   low_sine;
    } products_t;

    function automatic products_t multiply(input logic [TABLE_W-1:0] coarse,
                                           input logic signed [OFFSET_W-1:0] offset,
                                           input logic signed [SINE_W-1:0] sine);
      logic signed [HIGH_W-1:0] high;
      logic signed [LOW_W:0] low;
      products_t result;
      high = coarse[TABLE_W-1:LOW_W];
      low = {1'b0, coarse[LOW_W-1:0]};
      result.high_offset = high * offset;
      result.low_offset = low * offset;
      result.high_sine = high * sine;
      result.low_sine = low * sine;
      return result;
    endfunction

    function automatic logic signed [PAIR_W-1:0] join_high(input logic signed [PAIR_W-1:0] high,
                                                           input logic signed [PAIR_W-1:0] low);
      return (high <<< LOW_W) + low;
    endfunction

    logic [2*TABLE_W-1:0] coarse_q;
    logic signed [OFFSET_W-1:0] fine_offset_q;
    logic signed [SINE_W-1:0] fine_sine_q;
    logic signed [TABLE_W-1:0] coarse_re_q;
    logic signed [TABLE_W-1:0] coarse_im_q;
    products_t re_parts_q;
    products_t im_parts_q;
    logic signed [PAIR_W-1:0] offset_re;
    logic signed [PAIR_W-1:0] offset_im;
    logic signed [PAIR_W-1:0] sine_re;
    logic signed [PAIR_W-1:0] sine_im;
    logic signed [PAIR_W-1:0] pair_re;
    logic signed [PAIR_W-1:0] pair_im;
    logic signed [TWIDDLE_W-1:0] rounded_re;
    logic signed [TWIDDLE_W-1:0] rounded_im;
    logic signed [TWIDDLE_W-1:0] twiddle_re_q;
    logic signed [TWIDDLE_W-1:0] twiddle_im_q;

    // Look up C and F
    always_ff @(posedge clk) begin
      coarse_q <= COARSE_TABLE[coarse_index];
      fine_offset_q <= FINE_TABLE[fine_index][TABLE_W+OFFSET_W-1:TABLE_W];
      fine_sine_q <= FINE_TABLE[fine_index][SINE_W-1:0];
    end

    // Multiply the parts
    always_ff @(posedge clk) begin
      coarse_re_q <= coarse_q[2*TABLE_W-1:TABLE_W];
      coarse_im_q <= coarse_q[TABLE_W-1:0];
      re_parts_q  <= multiply(coarse_q[2*TABLE_W-1:TABLE_W], fine_offset_q, fine_sine_q);
      im_parts_q  <= multiply(coarse_q[TABLE_W-1:0], fine_offset_q, fine_sine_q);
    end

    // Combine with C 2^15 and round to 2^13 scale
    assign offset_re = join_high(PAIR_W'(re_parts_q.high_offset), PAIR_W'(re_parts_q.low_offset));
    assign offset_im = join_high(PAIR_W'(im_parts_q.high_offset), PAIR_W'(im_parts_q.low_offset));
    assign sine_re = join_high(PAIR_W'(re_parts_q.high_sine), PAIR_W'(re_parts_q.low_sine));
    assign sine_im = join_high(PAIR_W'(im_parts_q.high_sine), PAIR_W'(im_parts_q.low_sine));
    assign pair_re = (PAIR_W'(coarse_re_q) <<< SCALE_LOG) + offset_re - sine_im;
    assign pair_im = (PAIR_W'(coarse_im_q) <<< SCALE_LOG) + offset_im + sine_re;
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
