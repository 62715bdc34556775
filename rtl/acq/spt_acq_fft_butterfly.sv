// Radix-2 butterfly with delay feedback

module spt_acq_fft_butterfly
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

  localparam int unsigned SPAN = 2 ** SPAN_LOG;
  localparam int unsigned TAIL_W = SPAN_LOG + 1;
  localparam logic [LOG_L_MAX-1:0] SPAN_INDEX = LOG_L_MAX'(SPAN);
  localparam logic [TAIL_W-1:0] TAIL_START = TAIL_W'(SPAN);
  localparam int unsigned WORD_W = 2 * FFT_W;
  localparam logic signed [FFT_W+1:0] PART_MAX = (FFT_W + 2)'(32767);
  localparam logic signed [FFT_W+1:0] PART_MIN = -(FFT_W + 2)'(32768);

  typedef struct packed {
    logic                    clipped;
    logic signed [FFT_W-1:0] value;
  } part_t;

  logic [3:0] scale_index;
  logic scale_q;
  logic [15:0] mask_q;

  logic butterfly;
  logic signed [FFT_W-1:0] delayed_re;
  logic signed [FFT_W-1:0] delayed_im;
  logic [WORD_W-1:0] delayed;
  logic [WORD_W-1:0] feedback_q;
  part_t sum_re;
  part_t sum_im;
  part_t diff_re;
  part_t diff_im;
  logic sum_clipped;
  logic diff_clipped;

  logic [TAIL_W-1:0] tail_q;
  logic next_valid;
  logic next_first;
  logic next_last;

  logic first_q;
  logic last_q;
  logic [1:0] events_q;
  logic [SAT_COUNT_W-1:0] count_next;
  logic [SAT_COUNT_W-1:0] unused_count;
  logic [SAT_COUNT_W-1:0] pending_q;

  // Round, halve when scaled, and clip one part
  function automatic part_t shrink(input logic signed [FFT_W:0] value, input logic scale);
    logic signed [FFT_W+1:0] rounded;
    logic signed [FFT_W+1:0] shifted;
    part_t result;
    rounded = (FFT_W + 2)'(value) + (FFT_W + 2)'(scale);
    shifted = scale ? (rounded >>> 1) : rounded;
    if (shifted > PART_MAX) begin
      result = '{clipped: 1'b1, value: PART_MAX[FFT_W-1:0]};
    end else if (shifted < PART_MIN) begin
      result = '{clipped: 1'b1, value: PART_MIN[FFT_W-1:0]};
    end else begin
      result = '{clipped: 1'b0, value: shifted[FFT_W-1:0]};
    end
    return result;
  endfunction

  // Pick this stage's bit of the scaling mask
  assign scale_index = INVERSE ? 4'(SPAN_LOG) : 4'(log_l - LOG_N_W'(SPAN_LOG + 1));

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      mask_q  <= in_mask;
      scale_q <= in_mask[scale_index];
    end
  end

  // Delay line of the first half of every block
  // The feedback register closes the loop, so the line is one cycle shorter than the span.
  spt_acq_delay #(
      .WIDTH (WORD_W),
      .LENGTH(SPAN - 1)
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (feedback_q),
      .out  (delayed)
  );

  assign delayed_re = delayed[WORD_W-1:FFT_W];
  assign delayed_im = delayed[FFT_W-1:0];

  // Combine the delayed value with the input in the second half of a block
  assign butterfly = in_valid && in_index[SPAN_LOG];
  assign sum_re = shrink((FFT_W + 1)'(delayed_re) + (FFT_W + 1)'(in_re), scale_q);
  assign sum_im = shrink((FFT_W + 1)'(delayed_im) + (FFT_W + 1)'(in_im), scale_q);
  assign diff_re = shrink((FFT_W + 1)'(delayed_re) - (FFT_W + 1)'(in_re), scale_q);
  assign diff_im = shrink((FFT_W + 1)'(delayed_im) - (FFT_W + 1)'(in_im), scale_q);
  assign sum_clipped = sum_re.clipped || sum_im.clipped;
  assign diff_clipped = diff_re.clipped || diff_im.clipped;

  always_ff @(posedge clk) begin
    if (butterfly) begin
      out_re     <= sum_re.value;
      out_im     <= sum_im.value;
      feedback_q <= {diff_re.value, diff_im.value};
    end else begin
      out_re     <= delayed_re;
      out_im     <= delayed_im;
      feedback_q <= {in_re, in_im};
    end
  end

  // Follow the output frame, which lags the input by one span
  assign next_valid = (in_valid && (in_index >> SPAN_LOG) != '0) || (tail_q != '0);
  assign next_first = in_valid && (in_index == SPAN_INDEX);
  assign next_last  = (tail_q == TAIL_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q    <= '0;
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_index <= '0;
    end else begin
      if (in_valid && in_last) begin
        tail_q <= TAIL_START;
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 1'b1;
      end
      out_valid <= next_valid;
      out_first <= next_first;
      out_last  <= next_last;
      if (next_valid) begin
        out_index <= next_first ? '0 : out_index + 1'b1;
      end
    end
  end

  // Count the clipped sums and differences of the input frame
  // The upstream total is valid in the cycle after the last beat, and so is this stage's own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q  <= 1'b0;
      last_q   <= 1'b0;
      events_q <= '0;
    end else begin
      first_q  <= in_valid && in_first;
      last_q   <= in_valid && in_last;
      events_q <= butterfly ? {sum_clipped && diff_clipped, sum_clipped != diff_clipped} : 2'b00;
    end
  end

  spt_acq_fft_sat_count u_sat_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (first_q),
      .events     (events_q),
      .carry_valid(last_q),
      .carry      (in_sat),
      .count_next (count_next),
      .count      (unused_count)
  );

  // Hold the frame's total until its output ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (last_q) begin
      pending_q <= count_next;
    end
  end

  assign out_mask = mask_q;
  assign out_sat  = pending_q;

endmodule
