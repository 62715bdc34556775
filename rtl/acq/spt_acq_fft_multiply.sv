// Twiddle multiply of one stage

module spt_acq_fft_multiply
  import spt_acq_pkg::*;
#(
    parameter int unsigned SPAN_LOG  = 2,
    parameter int unsigned LOG_L_MAX = 16,
    parameter bit          INVERSE   = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                          in_valid,
    input logic                          in_first,
    input logic                          in_last,
    input logic        [  LOG_L_MAX-1:0] in_index,
    input logic signed [      FFT_W-1:0] in_re,
    input logic signed [      FFT_W-1:0] in_im,
    input logic        [           15:0] in_mask,
    input logic        [SAT_COUNT_W-1:0] in_sat,

    output logic                          out_valid,
    output logic                          out_first,
    output logic                          out_last,
    output logic        [  LOG_L_MAX-1:0] out_index,
    output logic signed [      FFT_W-1:0] out_re,
    output logic signed [      FFT_W-1:0] out_im,
    output logic        [           15:0] out_mask,
    output logic        [SAT_COUNT_W-1:0] out_sat
);

  // Four cycles for the twiddle, one for the products, one for the sums
  localparam int unsigned TWIDDLE_DELAY = 4;
  localparam int unsigned STAGES = TWIDDLE_DELAY + 2;
  localparam int unsigned PRODUCT_W = FFT_W + TWIDDLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned VALUE_HIGH_W = FFT_W - BYTE_W;
  localparam int unsigned TWIDDLE_HIGH_W = TWIDDLE_W - BYTE_W;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(4096);
  localparam logic signed [SUM_W-1:0] PART_MAX = SUM_W'(32767);
  localparam logic signed [SUM_W-1:0] PART_MIN = -SUM_W'(32768);

  // Products of the bytes of a value and a twiddle, the high bytes signed
  typedef struct packed {
    logic signed [VALUE_HIGH_W+TWIDDLE_HIGH_W-1:0] high_high;
    logic signed [VALUE_HIGH_W+BYTE_W:0]           high_low;
    logic signed [BYTE_W+TWIDDLE_HIGH_W:0]         low_high;
    logic signed [2*BYTE_W+1:0]                    low_low;
  } split_t;

  function automatic split_t multiply(input logic signed [FFT_W-1:0] value,
                                      input logic signed [TWIDDLE_W-1:0] twiddle);
    logic signed [VALUE_HIGH_W-1:0] value_high;
    logic signed [BYTE_W:0] value_low;
    logic signed [TWIDDLE_HIGH_W-1:0] twiddle_high;
    logic signed [BYTE_W:0] twiddle_low;
    split_t result;
    value_high = value[FFT_W-1:BYTE_W];
    value_low = {1'b0, value[BYTE_W-1:0]};
    twiddle_high = twiddle[TWIDDLE_W-1:BYTE_W];
    twiddle_low = {1'b0, twiddle[BYTE_W-1:0]};
    result.high_high = value_high * twiddle_high;
    result.high_low = value_high * twiddle_low;
    result.low_high = value_low * twiddle_high;
    result.low_low = value_low * twiddle_low;
    return result;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] join_bytes(input split_t product);
    return (PRODUCT_W'(product.high_high) <<< (2 * BYTE_W))
         + (PRODUCT_W'(product.high_low) <<< BYTE_W) + (PRODUCT_W'(product.low_high) <<< BYTE_W)
         + PRODUCT_W'(product.low_low);
  endfunction

  logic                          valid_q           [     STAGES-1];
  logic                          first_q           [     STAGES-1];
  logic                          last_q            [     STAGES-1];
  logic        [  LOG_L_MAX-1:0] index_q           [     STAGES-1];
  logic signed [      FFT_W-1:0] re_q              [TWIDDLE_DELAY];
  logic signed [      FFT_W-1:0] im_q              [TWIDDLE_DELAY];

  logic signed [  TWIDDLE_W-1:0] twiddle_re;
  logic signed [  TWIDDLE_W-1:0] twiddle_im;
  split_t                        re_re_q;
  split_t                        im_im_q;
  split_t                        re_im_q;
  split_t                        im_re_q;
  logic signed [  PRODUCT_W-1:0] re_re;
  logic signed [  PRODUCT_W-1:0] im_im;
  logic signed [  PRODUCT_W-1:0] re_im;
  logic signed [  PRODUCT_W-1:0] im_re;
  logic signed [      SUM_W-1:0] sum_re;
  logic signed [      SUM_W-1:0] sum_im;
  logic signed [      SUM_W-1:0] shifted_re;
  logic signed [      SUM_W-1:0] shifted_im;
  logic                          clipped_re;
  logic                          clipped_im;
  logic                          clipped_q;
  logic                          in_last_q;
  logic        [           15:0] mask_q;
  logic        [SAT_COUNT_W-1:0] unused_count_next;
  logic        [SAT_COUNT_W-1:0] count;

  spt_acq_fft_twiddle #(
      .SPAN_LOG (SPAN_LOG),
      .LOG_L_MAX(LOG_L_MAX)
  ) u_twiddle (
      .clk       (clk),
      .index     (in_index),
      .twiddle_re(twiddle_re),
      .twiddle_im(twiddle_im)
  );

  // Carry the frame control along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES - 1; s++) begin
        valid_q[s] <= 1'b0;
        first_q[s] <= 1'b0;
        last_q[s]  <= 1'b0;
        index_q[s] <= '0;
      end
    end else begin
      valid_q[0] <= in_valid;
      first_q[0] <= in_valid && in_first;
      last_q[0]  <= in_valid && in_last;
      index_q[0] <= in_index;
      for (int s = 1; s < STAGES - 1; s++) begin
        valid_q[s] <= valid_q[s-1];
        first_q[s] <= first_q[s-1];
        last_q[s]  <= last_q[s-1];
        index_q[s] <= index_q[s-1];
      end
    end
  end

  // Hold the value while its twiddle is formed
  always_ff @(posedge clk) begin
    re_q[0] <= in_re;
    im_q[0] <= in_im;
    for (int s = 1; s < TWIDDLE_DELAY; s++) begin
      re_q[s] <= re_q[s-1];
      im_q[s] <= im_q[s-1];
    end
  end

  // Multiply the parts byte by byte
  always_ff @(posedge clk) begin
    re_re_q <= multiply(re_q[TWIDDLE_DELAY-1], twiddle_re);
    im_im_q <= multiply(im_q[TWIDDLE_DELAY-1], twiddle_im);
    re_im_q <= multiply(re_q[TWIDDLE_DELAY-1], twiddle_im);
    im_re_q <= multiply(im_q[TWIDDLE_DELAY-1], twiddle_re);
  end

  assign re_re = join_bytes(re_re_q);
  assign im_im = join_bytes(im_im_q);
  assign re_im = join_bytes(re_im_q);
  assign im_re = join_bytes(im_re_q);

  // Sum, round and clip, with the conjugate twiddle in the inverse transform
  if (INVERSE) begin : g_conjugate
    assign sum_re = SUM_W'(re_re) + SUM_W'(im_im) + ROUND;
    assign sum_im = SUM_W'(im_re) - SUM_W'(re_im) + ROUND;
  end else begin : g_direct
    assign sum_re = SUM_W'(re_re) - SUM_W'(im_im) + ROUND;
    assign sum_im = SUM_W'(re_im) + SUM_W'(im_re) + ROUND;
  end

  assign shifted_re = sum_re >>> TWIDDLE_FRAC;
  assign shifted_im = sum_im >>> TWIDDLE_FRAC;
  assign clipped_re = (shifted_re > PART_MAX) || (shifted_re < PART_MIN);
  assign clipped_im = (shifted_im > PART_MAX) || (shifted_im < PART_MIN);

  always_ff @(posedge clk) begin
    if (shifted_re > PART_MAX) begin
      out_re <= PART_MAX[FFT_W-1:0];
    end else if (shifted_re < PART_MIN) begin
      out_re <= PART_MIN[FFT_W-1:0];
    end else begin
      out_re <= shifted_re[FFT_W-1:0];
    end
    if (shifted_im > PART_MAX) begin
      out_im <= PART_MAX[FFT_W-1:0];
    end else if (shifted_im < PART_MIN) begin
      out_im <= PART_MIN[FFT_W-1:0];
    end else begin
      out_im <= shifted_im[FFT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_index <= '0;
      clipped_q <= 1'b0;
      in_last_q <= 1'b0;
    end else begin
      out_valid <= valid_q[STAGES-2];
      out_first <= first_q[STAGES-2];
      out_last  <= last_q[STAGES-2];
      out_index <= index_q[STAGES-2];
      clipped_q <= valid_q[STAGES-2] && (clipped_re || clipped_im);
      in_last_q <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      mask_q <= in_mask;
    end
  end

  // Count clipped outputs, the upstream total arriving after its last beat
  spt_acq_fft_sat_count u_sat_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (out_first),
      .events     ({1'b0, clipped_q}),
      .carry_valid(in_last_q),
      .carry      (in_sat),
      .count_next (unused_count_next),
      .count      (count)
  );

  assign out_mask = mask_q;
  assign out_sat  = count;

endmodule
