// Streaming FFT, radix 2^2 with delay feedback

module spt_acq_fft
  import spt_acq_pkg::*;
#(
    parameter bit          INVERSE   = 1'b0,
    parameter int unsigned LOG_L_MAX = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LOG_N_W-1:0] log_l,

    spt_acq_stream_if.sink   in,
    spt_acq_stream_if.source out
);

  // The first output beat of a frame of 2^n points follows its first input beat by
  // 2^n + n + floor(n/2) + 6 ceil(n/2) - 4 cycles, in both directions.
  localparam int unsigned STAGES = LOG_L_MAX;
  localparam int unsigned INDEX_W = LOG_L_MAX;

  // Transform length, registered beside the input beat that it governs
  logic        [    LOG_N_W-1:0] log_l_q;

  // Input register
  logic                          in_valid_q;
  logic                          in_first_q;
  logic                          in_last_q;
  logic        [    INDEX_W-1:0] in_index_q;
  logic signed [      FFT_W-1:0] in_re_q;
  logic signed [      FFT_W-1:0] in_im_q;
  logic        [           15:0] in_mask_q;

  // Stage inputs and outputs
  logic                          stage_in_valid [STAGES];
  logic                          stage_in_first [STAGES];
  logic                          stage_in_last  [STAGES];
  logic        [    INDEX_W-1:0] stage_in_index [STAGES];
  logic signed [      FFT_W-1:0] stage_in_re    [STAGES];
  logic signed [      FFT_W-1:0] stage_in_im    [STAGES];
  logic        [           15:0] stage_in_mask  [STAGES];
  logic        [SAT_COUNT_W-1:0] stage_in_sat   [STAGES];
  logic                          stage_out_valid[STAGES];
  logic                          stage_out_first[STAGES];
  logic                          stage_out_last [STAGES];
  logic        [    INDEX_W-1:0] stage_out_index[STAGES];
  logic signed [      FFT_W-1:0] stage_out_re   [STAGES];
  logic signed [      FFT_W-1:0] stage_out_im   [STAGES];
  logic        [           15:0] stage_out_mask [STAGES];
  logic        [SAT_COUNT_W-1:0] stage_out_sat  [STAGES];

  // Last stage of the transform and the register after it
  logic                          end_valid;
  logic                          end_first;
  logic                          end_last;
  logic signed [      FFT_W-1:0] end_re;
  logic signed [      FFT_W-1:0] end_im;
  logic        [SAT_COUNT_W-1:0] end_sat;
  logic                          end_valid_q;
  logic                          end_first_q;
  logic                          end_last_q;
  logic signed [      FFT_W-1:0] end_re_q;
  logic signed [      FFT_W-1:0] end_im_q;

  // Frame information, two frames at most between input and output
  frame_meta_t                   meta_q         [     2];
  logic                          meta_write_q;
  logic                          meta_read_q;

  // The input's saturation count is not used, this FFT starts its own
  logic                          unused_in_sat;
  assign unused_in_sat = ^in.sat_count;

  // Number the input beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_l_q    <= LOG_N_W'(LOG_N_MIN);
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_index_q <= '0;
    end else begin
      log_l_q    <= log_l;
      in_valid_q <= in.valid;
      in_first_q <= in.valid && in.first;
      in_last_q  <= in.valid && in.last;
      if (in.valid) begin
        in_index_q <= in.first ? '0 : in_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_re_q <= in.re;
    in_im_q <= in.im;
    if (in.valid && in.first) begin
      in_mask_q <= in.meta.scale;
    end
  end

  // Feed each stage, leaving idle the stages that the transform length skips
  for (genvar x = 0; x < STAGES; x++) begin : g_feed
    logic active;

    assign active = (log_l_q > LOG_N_W'(x));

    if (INVERSE ? (x == 0) : (x == STAGES - 1)) begin : g_edge
      assign stage_in_valid[x] = active && in_valid_q;
      assign stage_in_first[x] = in_first_q;
      assign stage_in_last[x]  = in_last_q;
      assign stage_in_index[x] = in_index_q;
      assign stage_in_re[x]    = in_re_q;
      assign stage_in_im[x]    = in_im_q;
      assign stage_in_mask[x]  = in_mask_q;
      assign stage_in_sat[x]   = '0;
    end else begin : g_chain
      localparam int unsigned FROM = INVERSE ? x - 1 : x + 1;
      logic take_input;

      assign take_input = !INVERSE && (log_l_q == LOG_N_W'(x + 1));

      assign stage_in_valid[x] = active && (take_input ? in_valid_q : stage_out_valid[FROM]);
      assign stage_in_first[x] = take_input ? in_first_q : stage_out_first[FROM];
      assign stage_in_last[x]  = take_input ? in_last_q : stage_out_last[FROM];
      assign stage_in_index[x] = take_input ? in_index_q : stage_out_index[FROM];
      assign stage_in_re[x]    = take_input ? in_re_q : stage_out_re[FROM];
      assign stage_in_im[x]    = take_input ? in_im_q : stage_out_im[FROM];
      assign stage_in_mask[x]  = take_input ? in_mask_q : stage_out_mask[FROM];
      assign stage_in_sat[x]   = take_input ? '0 : stage_out_sat[FROM];
    end

    spt_acq_fft_stage #(
        .SPAN_LOG (x),
        .LOG_L_MAX(LOG_L_MAX),
        .INVERSE  (INVERSE)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .log_l    (log_l_q),
        .in_valid (stage_in_valid[x]),
        .in_first (stage_in_first[x]),
        .in_last  (stage_in_last[x]),
        .in_index (stage_in_index[x]),
        .in_re    (stage_in_re[x]),
        .in_im    (stage_in_im[x]),
        .in_mask  (stage_in_mask[x]),
        .in_sat   (stage_in_sat[x]),
        .out_valid(stage_out_valid[x]),
        .out_first(stage_out_first[x]),
        .out_last (stage_out_last[x]),
        .out_index(stage_out_index[x]),
        .out_re   (stage_out_re[x]),
        .out_im   (stage_out_im[x]),
        .out_mask (stage_out_mask[x]),
        .out_sat  (stage_out_sat[x])
    );
  end

  // Take the result from span 1 (forward) or from the transform's longest span (inverse)
  if (INVERSE) begin : g_inverse_end
    always_comb begin
      end_valid = stage_out_valid[STAGES-1];
      end_first = stage_out_first[STAGES-1];
      end_last  = stage_out_last[STAGES-1];
      end_re    = stage_out_re[STAGES-1];
      end_im    = stage_out_im[STAGES-1];
      end_sat   = stage_out_sat[STAGES-1];
      for (int x = LOG_N_MIN - 1; x < STAGES - 1; x++) begin
        if (log_l_q == LOG_N_W'(x + 1)) begin
          end_valid = stage_out_valid[x];
          end_first = stage_out_first[x];
          end_last  = stage_out_last[x];
          end_re    = stage_out_re[x];
          end_im    = stage_out_im[x];
          end_sat   = stage_out_sat[x];
        end
      end
    end
  end else begin : g_forward_end
    assign end_valid = stage_out_valid[0];
    assign end_first = stage_out_first[0];
    assign end_last = stage_out_last[0];
    assign end_re = stage_out_re[0];
    assign end_im = stage_out_im[0];
    assign end_sat = stage_out_sat[0];
  end

  // Wait one cycle for the frame's saturation total
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      end_first_q <= 1'b0;
      end_last_q  <= 1'b0;
    end else begin
      end_valid_q <= end_valid;
      end_first_q <= end_valid && end_first;
      end_last_q  <= end_valid && end_last;
    end
  end

  always_ff @(posedge clk) begin
    end_re_q <= end_re;
    end_im_q <= end_im;
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid     <= 1'b0;
      out.first     <= 1'b0;
      out.last      <= 1'b0;
      out.sat_count <= '0;
    end else begin
      out.valid     <= end_valid_q;
      out.first     <= end_first_q;
      out.last      <= end_last_q;
      out.sat_count <= end_last_q ? end_sat : '0;
    end
  end

  always_ff @(posedge clk) begin
    out.re <= end_re_q;
    out.im <= end_im_q;
  end

  // Keep the frame information of the input's last beat until the output's last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_write_q <= 1'b0;
      meta_read_q  <= 1'b0;
    end else begin
      if (in.valid && in.last) begin
        meta_write_q <= !meta_write_q;
      end
      if (out.valid && out.last) begin
        meta_read_q <= !meta_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid && in.last) begin
      meta_q[meta_write_q] <= in.meta;
    end
  end

  assign out.meta = meta_q[meta_read_q];

endmodule
