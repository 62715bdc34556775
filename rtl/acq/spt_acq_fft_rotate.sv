// Rotation by -j or +j on every fourth quarter of a block

module spt_acq_fft_rotate
  import spt_acq_pkg::*;
#(
    parameter int unsigned SPAN_LOG  = 1,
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

  localparam logic signed [FFT_W-1:0] PART_MAX = FFT_W'(32767);
  localparam logic signed [FFT_W-1:0] PART_MIN = FFT_W'(-32768);

  logic rotate;
  logic signed [FFT_W-1:0] negated;
  logic negate_clips;
  logic clipped_q;
  logic [15:0] mask_q;
  logic [SAT_COUNT_W-1:0] unused_count_next;
  logic [SAT_COUNT_W-1:0] count;

  // Negate the part that changes sign, clipping -(-32768)
  assign rotate = in_index[SPAN_LOG] && in_index[SPAN_LOG-1];
  assign negated = INVERSE ? -in_im : -in_re;
  assign negate_clips = INVERSE ? (in_im == PART_MIN) : (in_re == PART_MIN);

  always_ff @(posedge clk) begin
    if (!rotate) begin
      out_re <= in_re;
      out_im <= in_im;
    end else if (INVERSE) begin
      out_re <= negate_clips ? PART_MAX : negated;
      out_im <= in_re;
    end else begin
      out_re <= in_im;
      out_im <= negate_clips ? PART_MAX : negated;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_index <= '0;
      clipped_q <= 1'b0;
    end else begin
      out_valid <= in_valid;
      out_first <= in_valid && in_first;
      out_last  <= in_valid && in_last;
      out_index <= in_index;
      clipped_q <= in_valid && rotate && negate_clips;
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
      .carry_valid(out_last),
      .carry      (in_sat),
      .count_next (unused_count_next),
      .count      (count)
  );

  assign out_mask = mask_q;
  assign out_sat  = count;

endmodule
