// Input power windows of the resampler outputs

module spt_acq_in_pwr
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             out_valid,
    input logic                             out_restart,
    input logic signed [RESAMPLE_SUM_W-1:0] sum_i,
    input logic signed [RESAMPLE_SUM_W-1:0] sum_q,

    input logic [4:0] pwr_log,
    input logic       restart,

    output logic [31:0] mean,
    output logic [31:0] count
);

  localparam int unsigned PRODUCT_W = 2 * RESAMPLE_SUM_W;
  localparam int unsigned SQUARE_W = PRODUCT_W - 2;
  localparam int unsigned POWER_SUM_W = SQUARE_W + 1;
  localparam int unsigned ACC_W = POWER_SUM_W + PWR_LOG_MAX;
  localparam int unsigned ACC_LOW_W = 20;
  localparam int unsigned ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int unsigned INDEX_W = PWR_LOG_MAX;

  logic                   sq_valid_q;
  logic                   sq_restart_q;
  logic [   SQUARE_W-1:0] sq_i_q;
  logic [   SQUARE_W-1:0] sq_q_q;

  logic                   p_valid_q;
  logic                   p_restart_q;
  logic [POWER_SUM_W-1:0] p_q;

  logic                   window_first;
  logic [            4:0] log_clamped;
  logic                   window_last;
  logic [    ACC_LOW_W:0] low_sum;
  logic                   first_q;
  logic                   stale_q;
  logic [            4:0] log_q;
  logic [    INDEX_W-1:0] mask_q;
  logic [    INDEX_W-1:0] index_q;
  logic [  ACC_LOW_W-1:0] acc_low_q;
  logic [ ACC_HIGH_W-1:0] acc_high_q;
  logic                   carry_q;
  logic                   end_q;
  logic                   end_count_q;

  logic [      ACC_W-1:0] total_q;
  logic [            4:0] total_log_q;
  logic                   total_valid_q;
  logic                   total_count_q;

  logic [           31:0] mean_q;
  logic [           31:0] count_q;

  // Square the sums, which fit 18 bits at the slowest rate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_q   <= 1'b0;
      sq_restart_q <= 1'b0;
    end else begin
      sq_valid_q   <= out_valid;
      sq_restart_q <= out_valid && out_restart;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      sq_i_q <= SQUARE_W'(PRODUCT_W'(sum_i) * PRODUCT_W'(sum_i));
      sq_q_q <= SQUARE_W'(PRODUCT_W'(sum_q) * PRODUCT_W'(sum_q));
    end
  end

  // Add the two squares
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid_q   <= 1'b0;
      p_restart_q <= 1'b0;
    end else begin
      p_valid_q   <= sq_valid_q;
      p_restart_q <= sq_restart_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sq_valid_q) begin
      p_q <= POWER_SUM_W'(sq_i_q) + POWER_SUM_W'(sq_q_q);
    end
  end

  // Take the window length at its start, values out of range acting as the longest
  assign log_clamped = ((pwr_log < 5'(PWR_LOG_MIN)) || (pwr_log > 5'(PWR_LOG_MAX))) ?
      5'(PWR_LOG_MAX) : pwr_log;
  assign window_first = p_restart_q || first_q;
  assign window_last = !window_first && (index_q == mask_q);
  assign low_sum = (window_first ? '0 : {1'b0, acc_low_q}) + (ACC_LOW_W + 1)'(p_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      log_q   <= 5'(PWR_LOG_MAX);
      mask_q  <= '1;
      index_q <= '0;
    end else if (p_valid_q) begin
      first_q <= window_last;
      index_q <= window_first ? INDEX_W'(1) : index_q + 1'b1;
      if (window_first) begin
        log_q  <= log_clamped;
        mask_q <= INDEX_W'((32'd1 << log_clamped) - 1);
      end
    end
  end

  // Accumulate the window, the high part one cycle behind its carry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_low_q <= '0;
      acc_high_q <= '0;
      carry_q <= 1'b0;
    end else begin
      carry_q <= p_valid_q && low_sum[ACC_LOW_W];
      if (p_valid_q) begin
        acc_low_q <= low_sum[ACC_LOW_W-1:0];
      end
      if (p_valid_q && window_first) begin
        acc_high_q <= '0;
      end else begin
        acc_high_q <= acc_high_q + ACC_HIGH_W'(carry_q);
      end
    end
  end

  // Count no window that ended before a restart command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (restart) begin
      stale_q <= 1'b1;
    end else if (p_valid_q && p_restart_q) begin
      stale_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= 1'b0;
      end_count_q <= 1'b0;
      total_valid_q <= 1'b0;
      total_count_q <= 1'b0;
    end else begin
      end_q <= p_valid_q && window_last;
      end_count_q <= p_valid_q && window_last && !stale_q && !restart;
      total_valid_q <= end_q;
      total_count_q <= end_count_q && !restart;
    end
  end

  // Resolve the last carry of the window
  always_ff @(posedge clk) begin
    if (end_q) begin
      total_q <= {acc_high_q + ACC_HIGH_W'(carry_q), acc_low_q};
      total_log_q <= log_q;
    end
  end

  // Publish the mean and count the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_q  <= '0;
      count_q <= '0;
    end else begin
      if (total_valid_q) begin
        mean_q <= 32'(total_q >> total_log_q);
      end
      if (restart) begin
        count_q <= '0;
      end else if (total_count_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign mean  = mean_q;
  assign count = count_q;

endmodule
