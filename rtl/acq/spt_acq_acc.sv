// Power, non-coherent accumulation and peak search

module spt_acq_acc
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic clk,
    input logic rst_n,

    spt_acq_job_if.observer job,
    spt_acq_stream_if.sink  in,
    spt_acq_bin_if.source   bin_out
);

  localparam int unsigned CELL_IDX_W = $clog2(N_MAX);
  localparam int unsigned LAG_W = CELL_IDX_W + 1;
  localparam int unsigned SQUARE_W = 2 * FFT_W;
  localparam logic [SAT_COUNT_W-1:0] SAT_LIMIT = '1;

  // Saturating add of two counts
  function automatic logic [SAT_COUNT_W-1:0] add_counts(input logic [SAT_COUNT_W-1:0] a,
                                                        input logic [SAT_COUNT_W-1:0] b);
    logic [SAT_COUNT_W:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[SAT_COUNT_W] ? SAT_LIMIT : s[SAT_COUNT_W-1:0];
  endfunction

  // Job settings
  logic        [     LOG_N_W-1:0] log_n_q;
  logic        [ PWR_SHIFT_W-1:0] pwr_shift_q;
  logic        [      EXCL_W-1:0] excl_q;
  logic        [       THR_W-1:0] thr_q;
  logic        [  CELL_IDX_W-1:0] mask_q;

  // Input stage
  logic                           s0_valid_q;
  logic                           s0_last_q;
  logic        [       LAG_W-1:0] s0_lag_q;
  logic signed [       FFT_W-1:0] s0_re_q;
  logic signed [       FFT_W-1:0] s0_im_q;
  logic        [  CELL_IDX_W-1:0] s0_offset_q;
  logic                           s0_first_block_q;
  logic                           s0_last_block_q;
  logic        [       BIN_W-1:0] s0_bin_q;
  logic        [ SAT_COUNT_W-1:0] s0_sat_fwd_q;
  logic        [ SAT_COUNT_W-1:0] s0_sat_mul_q;
  logic        [ SAT_COUNT_W-1:0] s0_sat_inv_q;
  logic                           s0_parity_q;
  logic                           parity_q;

  // Pipeline to the add
  logic                           s1_valid_q;
  logic                           s1_keep_q;
  logic                           s1_last_q;
  logic        [  CELL_IDX_W-1:0] s1_cell_q;
  logic        [  CELL_IDX_W-1:0] s1_pos_q;
  logic                           s1_first_block_q;
  logic                           s1_last_block_q;
  logic                           s1_parity_q;
  logic        [    SQUARE_W-1:0] s1_re_square_q;
  logic        [    SQUARE_W-1:0] s1_im_square_q;
  logic                           s2_valid_q;
  logic                           s2_last_q;
  logic        [  CELL_IDX_W-1:0] s2_pos_q;
  logic                           s2_first_block_q;
  logic                           s2_last_block_q;
  logic                           s2_parity_q;
  logic        [     POWER_W-1:0] s2_sum_q;
  logic                           s3_valid_q;
  logic                           s3_last_q;
  logic        [  CELL_IDX_W-1:0] s3_pos_q;
  logic                           s3_first_block_q;
  logic                           s3_last_block_q;
  logic                           s3_parity_q;
  logic        [     POWER_W-1:0] s3_power_q;
  logic                           r_beat_q;
  logic                           r_last_q;
  logic        [  CELL_IDX_W-1:0] r_pos_q;
  logic                           r_first_block_q;
  logic                           r_last_block_q;
  logic                           r_parity_q;
  logic                           r_first_q;

  // Cell results
  logic                           r_valid;
  logic        [  CELL_IDX_W-1:0] r_cell;
  logic        [      CELL_W-1:0] r_value;
  logic                           r_clipped;
  logic        [             1:0] pending_parity;

  // Bin totals
  logic        [ SAT_COUNT_W-1:0] sat_fwd_q;
  logic        [ SAT_COUNT_W-1:0] sat_mul_q;
  logic        [ SAT_COUNT_W-1:0] sat_inv_q;
  logic        [       BIN_W-1:0] bin_q;
  logic                           clipped_q;
  logic                           finish_q;
  logic        [       BIN_W-1:0] out_bin_q;
  logic        [ SAT_COUNT_W-1:0] out_sat_fwd_q;
  logic        [ SAT_COUNT_W-1:0] out_sat_mul_q;
  logic        [ SAT_COUNT_W-1:0] out_sat_inv_q;
  logic                           out_clipped_q;

  // Peak search results
  logic                           peak_valid;
  logic        [      CELL_W-1:0] peak_max_value;
  logic        [CELL_INDEX_W-1:0] peak_max_index;
  logic        [      CELL_W-1:0] peak_left;
  logic        [      CELL_W-1:0] peak_right;
  logic        [      CELL_W-1:0] peak_second_value;
  logic        [CELL_INDEX_W-1:0] peak_second_index;
  logic        [      CELL_W-1:0] peak_mean;
  logic                           peak_detected;

  // Frame completion
  logic                           done_wait_q;
  logic                           done_parity_q;
  logic                           done_needs_bin_q;
  logic                           bin_sent_q;
  logic                           frame_done_q;

  // Take the job settings
  always_ff @(posedge clk) begin
    log_n_q <= job.current.log_n;
    pwr_shift_q <= job.current.pwr_shift;
    excl_q <= job.current.excl;
    thr_q <= job.current.thr;
    mask_q <= CELL_IDX_W'((LAG_W'(1) << job.current.log_n) - 1'b1);
  end

  // Register the data lags and count them from the first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      parity_q   <= 1'b0;
    end else begin
      s0_valid_q <= in.valid && (in.meta.kind == FRAME_DATA);
      if (in.valid && in.first && (in.meta.kind == FRAME_DATA)) begin
        parity_q <= !parity_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) begin
      s0_lag_q <= in.first ? '0 : s0_lag_q + 1'b1;
      s0_last_q <= in.last;
      s0_re_q <= in.re;
      s0_im_q <= in.im;
      s0_offset_q <= in.meta.offset[CELL_IDX_W-1:0];
      s0_first_block_q <= in.meta.first_block;
      s0_last_block_q <= in.meta.last_block;
      s0_bin_q <= in.meta.bin;
      s0_sat_fwd_q <= in.meta.sat_fwd;
      s0_sat_mul_q <= in.meta.sat_mul;
      s0_sat_inv_q <= in.sat_count;
      s0_parity_q <= in.first ? !parity_q : parity_q;
    end
  end

  // Square, add, shift; map the lag to its cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_keep_q  <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      r_beat_q   <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s1_keep_q  <= s0_valid_q && ((s0_lag_q & ~LAG_W'(mask_q)) == '0);
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      r_beat_q   <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_last_q <= s0_last_q;
    s1_cell_q <= (CELL_IDX_W'(s0_lag_q) - s0_offset_q) & mask_q;
    s1_pos_q <= CELL_IDX_W'(s0_lag_q);
    s1_first_block_q <= s0_first_block_q;
    s1_last_block_q <= s0_last_block_q;
    s1_parity_q <= s0_parity_q;
    s1_re_square_q <= SQUARE_W'(s0_re_q * s0_re_q);
    s1_im_square_q <= SQUARE_W'(s0_im_q * s0_im_q);

    s2_last_q <= s1_last_q;
    s2_pos_q <= s1_pos_q;
    s2_first_block_q <= s1_first_block_q;
    s2_last_block_q <= s1_last_block_q;
    s2_parity_q <= s1_parity_q;
    s2_sum_q <= POWER_W'(s1_re_square_q + s1_im_square_q);

    s3_last_q <= s2_last_q;
    s3_pos_q <= s2_pos_q;
    s3_first_block_q <= s2_first_block_q;
    s3_last_block_q <= s2_last_block_q;
    s3_parity_q <= s2_parity_q;
    s3_power_q <= s2_sum_q >> pwr_shift_q;

    r_last_q <= s3_last_q;
    r_pos_q <= s3_pos_q;
    r_first_block_q <= s3_first_block_q;
    r_last_block_q <= s3_last_block_q;
    r_parity_q <= s3_parity_q;
    r_first_q <= s3_pos_q == '0;
  end

  spt_acq_acc_cells #(
      .N_MAX(N_MAX)
  ) u_cells (
      .clk           (clk),
      .rst_n         (rst_n),
      .s1_keep       (s1_keep_q),
      .s1_add        (!s1_first_block_q),
      .s1_cell       (s1_cell_q),
      .s1_parity     (s1_parity_q),
      .s3_power      (s3_power_q),
      .r_valid       (r_valid),
      .r_cell        (r_cell),
      .r_value       (r_value),
      .r_clipped     (r_clipped),
      .pending_parity(pending_parity)
  );

  // Sum the saturation counts of the bin's blocks
  always_ff @(posedge clk) begin
    if (s0_valid_q && s0_last_q) begin
      sat_fwd_q <= s0_first_block_q ? s0_sat_fwd_q : add_counts(sat_fwd_q, s0_sat_fwd_q);
      sat_mul_q <= s0_first_block_q ? s0_sat_mul_q : add_counts(sat_mul_q, s0_sat_mul_q);
      sat_inv_q <= s0_first_block_q ? s0_sat_inv_q : add_counts(sat_inv_q, s0_sat_inv_q);
      bin_q <= s0_bin_q;
    end
  end

  // Note a clipped cell in any block of the bin
  always_ff @(posedge clk) begin
    if (r_valid) begin
      clipped_q <= (r_first_block_q && r_first_q) ? r_clipped : (clipped_q || r_clipped);
    end
  end

  // Finish the search the cycle after the bin's last frame has passed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= r_beat_q && r_last_q && r_last_block_q;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_q) begin
      out_bin_q <= bin_q;
      out_sat_fwd_q <= sat_fwd_q;
      out_sat_mul_q <= sat_mul_q;
      out_sat_inv_q <= sat_inv_q;
      out_clipped_q <= clipped_q;
    end
  end

  spt_acq_acc_peak #(
      .N_MAX(N_MAX)
  ) u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .log_n       (log_n_q),
      .excl        (excl_q),
      .thr         (thr_q),
      .cell_valid  (r_valid && r_last_block_q),
      .cell_first  (r_first_q),
      .cell_pos    (r_pos_q),
      .cell_index  (r_cell),
      .cell_value  (r_value),
      .finish      (finish_q),
      .result_valid(peak_valid),
      .max_value   (peak_max_value),
      .max_index   (peak_max_index),
      .left        (peak_left),
      .right       (peak_right),
      .second_value(peak_second_value),
      .second_index(peak_second_index),
      .mean        (peak_mean),
      .detected    (peak_detected)
  );

  assign bin_out.valid = peak_valid;
  assign bin_out.result.bin = out_bin_q;
  assign bin_out.result.max_value = peak_max_value;
  assign bin_out.result.max_index = peak_max_index;
  assign bin_out.result.left = peak_left;
  assign bin_out.result.right = peak_right;
  assign bin_out.result.second_value = peak_second_value;
  assign bin_out.result.second_index = peak_second_index;
  assign bin_out.result.mean = peak_mean;
  assign bin_out.result.detected = peak_detected;
  assign bin_out.result.cell_saturated = out_clipped_q;
  assign bin_out.result.sat_fwd = out_sat_fwd_q;
  assign bin_out.result.sat_mul = out_sat_mul_q;
  assign bin_out.result.sat_inv = out_sat_inv_q;

  // Report a frame once its writes are done, and a bin's last frame once its result is out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_wait_q <= 1'b0;
      done_parity_q <= 1'b0;
      done_needs_bin_q <= 1'b0;
      bin_sent_q <= 1'b0;
      frame_done_q <= 1'b0;
    end else begin
      frame_done_q <= 1'b0;
      if (peak_valid) begin
        bin_sent_q <= 1'b1;
      end
      if (r_beat_q && r_last_q) begin
        done_wait_q <= 1'b1;
        done_parity_q <= r_parity_q;
        done_needs_bin_q <= r_last_block_q;
      end else if (done_wait_q && !pending_parity[done_parity_q]
                   && (!done_needs_bin_q || bin_sent_q || peak_valid)) begin
        done_wait_q  <= 1'b0;
        frame_done_q <= 1'b1;
        if (done_needs_bin_q) begin
          bin_sent_q <= 1'b0;
        end
      end
    end
  end

  assign bin_out.frame_done = frame_done_q;

endmodule
