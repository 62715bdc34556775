// Code spectrum store and conjugate multiply

module spt_acq_mul
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic                     clk,
    input logic                     rst_n,
          spt_acq_job_if.observer   job,
          spt_acq_stream_if.sink    in,
          spt_acq_stream_if.source  out,
          spt_acq_res_if.multiplier res
);

  localparam int unsigned DEPTH = 2 * N_MAX;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = 2 * FFT_W;
  localparam int unsigned PRODUCT_W = 2 * FFT_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUND_W = SUM_W + 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } beat_t;

  // Input stage
  beat_t stage0;
  logic code0;
  logic [SAT_COUNT_W-1:0] sat_in0;
  logic [ADDR_W-1:0] addr0;
  logic signed [FFT_W-1:0] re0;
  logic signed [FFT_W-1:0] im0;

  // Pipeline
  beat_t stage1;
  beat_t stage2;
  beat_t stage3;
  beat_t stage4;
  beat_t stage5;
  logic signed [FFT_W-1:0] data_re1;
  logic signed [FFT_W-1:0] data_im1;
  logic [WORD_W-1:0] code_word;
  logic signed [FFT_W-1:0] data_re2;
  logic signed [FFT_W-1:0] data_im2;
  logic signed [FFT_W-1:0] code_re2;
  logic signed [FFT_W-1:0] code_im2;
  logic signed [PRODUCT_W-1:0] re_re3;
  logic signed [PRODUCT_W-1:0] im_im3;
  logic signed [PRODUCT_W-1:0] im_re3;
  logic signed [PRODUCT_W-1:0] re_im3;
  logic signed [SUM_W-1:0] prod_re4;
  logic signed [SUM_W-1:0] prod_im4;
  logic signed [SUM_W:0] shift_re5;
  logic signed [SUM_W:0] shift_im5;
  logic signed [ROUND_W-1:0] round_re;
  logic signed [ROUND_W-1:0] round_im;
  logic clip_re;
  logic clip_im;

  // Settings and frame side information
  logic [MUL_SHIFT_W-1:0] shift_q;
  logic [15:0] scale_q;
  frame_meta_t meta_in_q;
  frame_meta_t meta_out_q;
  logic [SAT_COUNT_W-1:0] sat_fwd_q;
  logic [SAT_COUNT_W-1:0] sat_count_q;
  logic [SAT_COUNT_W-1:0] sat_count_base;

  // Hold the job's settings
  always_ff @(posedge clk) begin
    shift_q <= job.current.mul_shift;
    scale_q <= job.current.scale_inv;
  end

  // Register the input and number the beats of each frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage0 <= '0;
      addr0  <= '0;
    end else begin
      stage0 <= '{valid: in.valid, first: in.valid && in.first, last: in.valid && in.last};
      if (in.valid) addr0 <= in.first ? '0 : addr0 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    code0   <= (in.meta.kind == FRAME_CODE);
    sat_in0 <= in.sat_count;
    re0     <= in.re;
    im0     <= in.im;
  end

  // Keep the data frame's description and the forward FFT's count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_in_q <= '0;
      sat_fwd_q <= '0;
    end else begin
      if (in.valid && in.first && in.meta.kind == FRAME_DATA) meta_in_q <= in.meta;
      if (stage0.last && !code0) sat_fwd_q <= sat_in0;
    end
  end

  // Store a code frame, or read the stored value for a data frame
  spt_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_code_ram (
      .clk  (clk),
      .en   (stage0.valid),
      .we   (code0),
      .addr (addr0),
      .wdata({re0, im0}),
      .rdata(code_word)
  );

  // Report the code frame's forward FFT saturations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res.code_sat_valid <= 1'b0;
      res.code_sat       <= '0;
    end else begin
      res.code_sat_valid <= stage0.last && code0;
      if (stage0.last && code0) res.code_sat <= sat_in0;
    end
  end

  // Move the data beats along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1 <= '0;
      stage2 <= '0;
      stage3 <= '0;
      stage4 <= '0;
      stage5 <= '0;
    end else begin
      stage1 <= code0 ? '0 : stage0;
      stage2 <= stage1;
      stage3 <= stage2;
      stage4 <= stage3;
      stage5 <= stage4;
    end
  end

  // Align the data with the code word read
  always_ff @(posedge clk) begin
    data_re1 <= re0;
    data_im1 <= im0;
    data_re2 <= data_re1;
    data_im2 <= data_im1;
    code_re2 <= code_word[WORD_W-1:FFT_W];
    code_im2 <= code_word[FFT_W-1:0];
  end

  // Multiply
  always_ff @(posedge clk) begin
    re_re3 <= PRODUCT_W'(data_re2) * PRODUCT_W'(code_re2);
    im_im3 <= PRODUCT_W'(data_im2) * PRODUCT_W'(code_im2);
    im_re3 <= PRODUCT_W'(data_im2) * PRODUCT_W'(code_re2);
    re_im3 <= PRODUCT_W'(data_re2) * PRODUCT_W'(code_im2);
  end

  // Add
  always_ff @(posedge clk) begin
    prod_re4 <= SUM_W'(re_re3) + SUM_W'(im_im3);
    prod_im4 <= SUM_W'(im_re3) - SUM_W'(re_im3);
  end

  // Shift with one guard bit below, which then holds the rounding bit
  always_ff @(posedge clk) begin
    shift_re5 <= $signed({prod_re4, 1'b0}) >>> shift_q;
    shift_im5 <= $signed({prod_im4, 1'b0}) >>> shift_q;
  end

  // Round half up and saturate
  assign round_re = ROUND_W'($signed(shift_re5[SUM_W:1])) + ROUND_W'(shift_re5[0]);
  assign round_im = ROUND_W'($signed(shift_im5[SUM_W:1])) + ROUND_W'(shift_im5[0]);
  assign clip_re  = (round_re > ROUND_W'(32767)) || (round_re < -ROUND_W'(32768));
  assign clip_im  = (round_im > ROUND_W'(32767)) || (round_im < -ROUND_W'(32768));

  function automatic logic signed [FFT_W-1:0] sat16(input logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(32767)) return FFT_W'(32767);
    if (value < -ROUND_W'(32768)) return -FFT_W'(32768);
    return FFT_W'(value);
  endfunction

  assign sat_count_base = stage5.first ? '0 : sat_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid   <= 1'b0;
      out.first   <= 1'b0;
      out.last    <= 1'b0;
      out.re      <= '0;
      out.im      <= '0;
      sat_count_q <= '0;
      meta_out_q  <= '0;
    end else begin
      out.valid <= stage5.valid;
      out.first <= stage5.first;
      out.last  <= stage5.last;
      out.re    <= sat16(round_re);
      out.im    <= sat16(round_im);
      if (stage5.valid) begin
        sat_count_q <= sat_count_base + SAT_COUNT_W'((clip_re || clip_im) && sat_count_base != '1);
      end
      if (stage5.first) begin
        meta_out_q       <= meta_in_q;
        meta_out_q.scale <= scale_q;
      end
    end
  end

  // Send the counts with the frame, complete on its last beat
  always_comb begin
    out.meta         = meta_out_q;
    out.meta.sat_fwd = sat_fwd_q;
    out.meta.sat_mul = sat_count_q;
  end

  assign out.sat_count = sat_count_q;

endmodule
