// One butterfly stage with its rotation or twiddle

module spt_acq_fft_stage
  import spt_acq_pkg::*;
#(
    parameter int unsigned SPAN_LOG  = 0,
    parameter int unsigned LOG_L_MAX = 16,
    parameter bit          INVERSE   = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LOG_N_W-1:0] log_l,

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

  // Link between the butterfly and the operation beside it
  logic                          link_valid;
  logic                          link_first;
  logic                          link_last;
  logic        [  LOG_L_MAX-1:0] link_index;
  logic signed [      FFT_W-1:0] link_re;
  logic signed [      FFT_W-1:0] link_im;
  logic        [           15:0] link_mask;
  logic        [SAT_COUNT_W-1:0] link_sat;

  // Operation input and output, before or after the butterfly
  logic                          op_in_valid;
  logic                          op_in_first;
  logic                          op_in_last;
  logic        [  LOG_L_MAX-1:0] op_in_index;
  logic signed [      FFT_W-1:0] op_in_re;
  logic signed [      FFT_W-1:0] op_in_im;
  logic        [           15:0] op_in_mask;
  logic        [SAT_COUNT_W-1:0] op_in_sat;
  logic                          op_out_valid;
  logic                          op_out_first;
  logic                          op_out_last;
  logic        [  LOG_L_MAX-1:0] op_out_index;
  logic signed [      FFT_W-1:0] op_out_re;
  logic signed [      FFT_W-1:0] op_out_im;
  logic        [           15:0] op_out_mask;
  logic        [SAT_COUNT_W-1:0] op_out_sat;

  // Butterfly input and output
  logic                          bf_in_valid;
  logic                          bf_in_first;
  logic                          bf_in_last;
  logic        [  LOG_L_MAX-1:0] bf_in_index;
  logic signed [      FFT_W-1:0] bf_in_re;
  logic signed [      FFT_W-1:0] bf_in_im;
  logic        [           15:0] bf_in_mask;
  logic        [SAT_COUNT_W-1:0] bf_in_sat;
  logic                          bf_out_valid;
  logic                          bf_out_first;
  logic                          bf_out_last;
  logic        [  LOG_L_MAX-1:0] bf_out_index;
  logic signed [      FFT_W-1:0] bf_out_re;
  logic signed [      FFT_W-1:0] bf_out_im;
  logic        [           15:0] bf_out_mask;
  logic        [SAT_COUNT_W-1:0] bf_out_sat;

  // Order the two parts: butterfly first in the forward transform
  if (INVERSE) begin : g_op_first
    assign op_in_valid = in_valid;
    assign op_in_first = in_first;
    assign op_in_last  = in_last;
    assign op_in_index = in_index;
    assign op_in_re    = in_re;
    assign op_in_im    = in_im;
    assign op_in_mask  = in_mask;
    assign op_in_sat   = in_sat;

    assign bf_in_valid = link_valid;
    assign bf_in_first = link_first;
    assign bf_in_last  = link_last;
    assign bf_in_index = link_index;
    assign bf_in_re    = link_re;
    assign bf_in_im    = link_im;
    assign bf_in_mask  = link_mask;
    assign bf_in_sat   = link_sat;

    assign link_valid  = op_out_valid;
    assign link_first  = op_out_first;
    assign link_last   = op_out_last;
    assign link_index  = op_out_index;
    assign link_re     = op_out_re;
    assign link_im     = op_out_im;
    assign link_mask   = op_out_mask;
    assign link_sat    = op_out_sat;

    assign out_valid   = bf_out_valid;
    assign out_first   = bf_out_first;
    assign out_last    = bf_out_last;
    assign out_index   = bf_out_index;
    assign out_re      = bf_out_re;
    assign out_im      = bf_out_im;
    assign out_mask    = bf_out_mask;
    assign out_sat     = bf_out_sat;
  end else begin : g_butterfly_first
    assign bf_in_valid = in_valid;
    assign bf_in_first = in_first;
    assign bf_in_last  = in_last;
    assign bf_in_index = in_index;
    assign bf_in_re    = in_re;
    assign bf_in_im    = in_im;
    assign bf_in_mask  = in_mask;
    assign bf_in_sat   = in_sat;

    assign op_in_valid = link_valid;
    assign op_in_first = link_first;
    assign op_in_last  = link_last;
    assign op_in_index = link_index;
    assign op_in_re    = link_re;
    assign op_in_im    = link_im;
    assign op_in_mask  = link_mask;
    assign op_in_sat   = link_sat;

    assign link_valid  = bf_out_valid;
    assign link_first  = bf_out_first;
    assign link_last   = bf_out_last;
    assign link_index  = bf_out_index;
    assign link_re     = bf_out_re;
    assign link_im     = bf_out_im;
    assign link_mask   = bf_out_mask;
    assign link_sat    = bf_out_sat;

    assign out_valid   = op_out_valid;
    assign out_first   = op_out_first;
    assign out_last    = op_out_last;
    assign out_index   = op_out_index;
    assign out_re      = op_out_re;
    assign out_im      = op_out_im;
    assign out_mask    = op_out_mask;
    assign out_sat     = op_out_sat;
  end

  spt_acq_fft_butterfly #(
      .SPAN_LOG (SPAN_LOG),
      .LOG_L_MAX(LOG_L_MAX),
      .INVERSE  (INVERSE)
  ) u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .log_l    (log_l),
      .in_valid (bf_in_valid),
      .in_first (bf_in_first),
      .in_last  (bf_in_last),
      .in_index (bf_in_index),
      .in_re    (bf_in_re),
      .in_im    (bf_in_im),
      .in_mask  (bf_in_mask),
      .in_sat   (bf_in_sat),
      .out_valid(bf_out_valid),
      .out_first(bf_out_first),
      .out_last (bf_out_last),
      .out_index(bf_out_index),
      .out_re   (bf_out_re),
      .out_im   (bf_out_im),
      .out_mask (bf_out_mask),
      .out_sat  (bf_out_sat)
  );

  // Span 1 takes no twiddle (exponent 0), odd spans rotate, even spans multiply
  if (SPAN_LOG == 0) begin : g_pass
    assign op_out_valid = op_in_valid;
    assign op_out_first = op_in_first;
    assign op_out_last  = op_in_last;
    assign op_out_index = op_in_index;
    assign op_out_re    = op_in_re;
    assign op_out_im    = op_in_im;
    assign op_out_mask  = op_in_mask;
    assign op_out_sat   = op_in_sat;
  end else if (SPAN_LOG % 2 == 1) begin : g_rotate
    spt_acq_fft_rotate #(
        .SPAN_LOG (SPAN_LOG),
        .LOG_L_MAX(LOG_L_MAX),
        .INVERSE  (INVERSE)
    ) u_rotate (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (op_in_valid),
        .in_first (op_in_first),
        .in_last  (op_in_last),
        .in_index (op_in_index),
        .in_re    (op_in_re),
        .in_im    (op_in_im),
        .in_mask  (op_in_mask),
        .in_sat   (op_in_sat),
        .out_valid(op_out_valid),
        .out_first(op_out_first),
        .out_last (op_out_last),
        .out_index(op_out_index),
        .out_re   (op_out_re),
        .out_im   (op_out_im),
        .out_mask (op_out_mask),
        .out_sat  (op_out_sat)
    );
  end else begin : g_multiply
    spt_acq_fft_multiply #(
        .SPAN_LOG (SPAN_LOG),
        .LOG_L_MAX(LOG_L_MAX),
        .INVERSE  (INVERSE)
    ) u_multiply (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (op_in_valid),
        .in_first (op_in_first),
        .in_last  (op_in_last),
        .in_index (op_in_index),
        .in_re    (op_in_re),
        .in_im    (op_in_im),
        .in_mask  (op_in_mask),
        .in_sat   (op_in_sat),
        .out_valid(op_out_valid),
        .out_first(op_out_first),
        .out_last (op_out_last),
        .out_index(op_out_index),
        .out_re   (op_out_re),
        .out_im   (op_out_im),
        .out_mask (op_out_mask),
        .out_sat  (op_out_sat)
    );
  end

endmodule
