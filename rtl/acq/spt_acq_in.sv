// Acquisition sample intake and capture

module spt_acq_in
  import spt_acq_pkg::*;
#(
    parameter int unsigned SNAP_SAMPLES = 131072
) (
    input logic clk,
    input logic rst_n,

    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,

    spt_acq_cap_if.intake cap,
    spt_acq_snap_if.store snap
);

  localparam int unsigned SNAP_WORDS = SNAP_SAMPLES / SNAP_LANES;
  localparam int unsigned SNAP_ADDR_W = $clog2(SNAP_WORDS);
  localparam int unsigned LEN_W = 18;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned LEVEL_W = IN_CODE_W + 1;
  localparam int unsigned ROUND_W = RESAMPLE_SUM_W + 1;
  localparam int unsigned LANE_W = $clog2(SNAP_LANES);
  localparam int unsigned PACK_W = SNAP_WORD_W - SNAP_SAMPLE_W;
  localparam int unsigned COUNT_HALF_W = SAMPLE_COUNT_W / 2;
  localparam logic [COUNT_HALF_W-1:0] LOW_BEFORE_FULL = {{(COUNT_HALF_W - 1) {1'b1}}, 1'b0};
  localparam logic signed [ROUND_W-1:0] QUANT_MAX = ROUND_W'(7);
  localparam logic signed [ROUND_W-1:0] QUANT_MIN = -ROUND_W'(8);

  // Sample counter
  logic                             accept;
  logic        [SAMPLE_COUNT_W-1:0] count_q;
  logic                             low_full_q;

  // Capture settings and state
  logic                             start_take;
  logic                             busy_q;
  logic                             armed_q;
  logic                             timed_q;
  logic        [SAMPLE_COUNT_W-1:0] at_q;
  logic        [         LEN_W-1:0] len_q;
  logic        [         LEN_W-1:0] len_last_q;
  logic        [   REQ_SHIFT_W-1:0] shift_q;
  logic        [       PHASE_W-1:0] rate_q;
  logic                             at_reached;
  logic                             first;
  logic                             snap_valid_q;
  logic        [         LEN_W-1:0] snap_len_q;
  logic        [SAMPLE_COUNT_W-1:0] start_sample_q;
  logic        [              31:0] sat_count_q;
  logic                             done_q;

  // Power restart marker
  logic                             pwr_pending_q;

  // Resampler stage
  logic                             s1_valid_q;
  logic                             s1_first_q;
  logic                             s1_mark_q;
  logic        [     IN_CODE_W-1:0] s1_i_q;
  logic        [     IN_CODE_W-1:0] s1_q_q;
  logic signed [       LEVEL_W-1:0] level_i;
  logic signed [       LEVEL_W-1:0] level_q;
  logic        [       PHASE_W-1:0] phase_q;
  logic        [         PHASE_W:0] phase_sum;
  logic                             emit;
  logic signed [RESAMPLE_SUM_W-1:0] sum_i_q;
  logic signed [RESAMPLE_SUM_W-1:0] sum_q_q;
  logic signed [RESAMPLE_SUM_W-1:0] total_i;
  logic signed [RESAMPLE_SUM_W-1:0] total_q;
  logic                             cap_run_q;
  logic                             cap_run_now;
  logic                             cap_out;
  logic        [         LEN_W-1:0] cap_index_q;
  logic                             pwr_sticky_q;

  // Output stage
  logic                             o_valid_q;
  logic                             o_restart_q;
  logic                             o_cap_q;
  logic                             o_last_q;
  logic        [         LEN_W-1:0] o_index_q;
  logic signed [RESAMPLE_SUM_W-1:0] o_sum_i_q;
  logic signed [RESAMPLE_SUM_W-1:0] o_sum_q_q;
  logic signed [       ROUND_W-1:0] round_add;
  logic signed [       ROUND_W-1:0] round_i;
  logic signed [       ROUND_W-1:0] round_q;
  logic        [     IN_CODE_W-1:0] quant_i;
  logic        [     IN_CODE_W-1:0] quant_q;
  logic                             clip_i;
  logic                             clip_q;

  // Packing stage
  logic                             p_cap_q;
  logic                             p_last_q;
  logic                             p_sat_q;
  logic        [         LEN_W-1:0] p_index_q;
  logic        [ SNAP_SAMPLE_W-1:0] p_byte_q;
  logic        [        PACK_W-1:0] pack_q;
  logic                             word_valid;
  logic        [   SNAP_ADDR_W-1:0] word_addr;
  logic        [   SNAP_WORD_W-1:0] word_data;
  logic                             write_done;

  assign accept = rst_n && sample_valid;
  assign start_take = cap.start && !busy_q;

  // Count accepted samples, the high half carried by a flag of the low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      low_full_q <= 1'b0;
    end else if (accept) begin
      count_q[COUNT_HALF_W-1:0] <= count_q[COUNT_HALF_W-1:0] + 1'b1;
      if (low_full_q) begin
        count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] <= count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] + 1'b1;
      end
      low_full_q <= count_q[COUNT_HALF_W-1:0] == LOW_BEFORE_FULL;
    end
  end

  // Take the capture settings at the command
  always_ff @(posedge clk) begin
    if (start_take) begin
      timed_q <= cap.timed;
      at_q <= cap.at;
      len_q <= cap.len;
      len_last_q <= cap.len - 1'b1;
      shift_q <= cap.shift;
    end
  end

  // Follow the rate register between captures
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (!busy_q) begin
      rate_q <= cap.rate;
    end
  end

  // Compare the count with the start time by halves
  assign at_reached = (count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] > at_q[SAMPLE_COUNT_W-1:COUNT_HALF_W]) ||
      ((count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] == at_q[SAMPLE_COUNT_W-1:COUNT_HALF_W]) &&
       (count_q[COUNT_HALF_W-1:0] >= at_q[COUNT_HALF_W-1:0]));

  assign first = armed_q && accept && (!timed_q || at_reached);

  // Track the capture from the command to its last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      armed_q <= 1'b0;
      snap_valid_q <= 1'b0;
      snap_len_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= write_done;
      if (start_take) begin
        busy_q <= 1'b1;
        armed_q <= 1'b1;
        snap_valid_q <= 1'b0;
        snap_len_q <= '0;
      end else begin
        if (first) begin
          armed_q <= 1'b0;
        end
        if (write_done) begin
          busy_q <= 1'b0;
          snap_valid_q <= 1'b1;
          snap_len_q <= len_q;
        end
      end
    end
  end

  // Report the count of the first sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_sample_q <= '0;
    end else if (first) begin
      start_sample_q <= count_q;
    end
  end

  // Mark the first sample after a power restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_pending_q <= 1'b0;
    end else if (cap.pwr_restart) begin
      pwr_pending_q <= 1'b1;
    end else if (accept) begin
      pwr_pending_q <= 1'b0;
    end
  end

  // Register the sample for the resampler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_mark_q  <= 1'b0;
    end else begin
      s1_valid_q <= accept;
      s1_first_q <= first;
      s1_mark_q  <= accept && pwr_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_i_q <= sample_i;
      s1_q_q <= sample_q;
    end
  end

  // Step the rate NCO and add the levels, restarting at the capture's first sample
  assign level_i = {s1_i_q, 1'b1};
  assign level_q = {s1_q_q, 1'b1};
  // A restart starts the phase from 0, and RATE alone never carries, so the
  // restart is applied after the add to keep it off the carry path.
  assign phase_sum = {1'b0, phase_q} + {1'b0, rate_q};
  assign emit = s1_valid_q && !s1_first_q && phase_sum[PHASE_W];
  assign total_i = (s1_first_q ? '0 : sum_i_q) + RESAMPLE_SUM_W'(level_i);
  assign total_q = (s1_first_q ? '0 : sum_q_q) + RESAMPLE_SUM_W'(level_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else if (s1_valid_q) begin
      phase_q <= s1_first_q ? rate_q : phase_sum[PHASE_W-1:0];
      sum_i_q <= emit ? '0 : total_i;
      sum_q_q <= emit ? '0 : total_q;
    end
  end

  // Count the capture's outputs
  assign cap_run_now = cap_run_q || s1_first_q;
  assign cap_out = emit && cap_run_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_run_q <= 1'b0;
    end else if (cap_out && (cap_index_q == len_last_q)) begin
      cap_run_q <= 1'b0;
    end else if (s1_valid_q && s1_first_q) begin
      cap_run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      cap_index_q <= '0;
    end else if (cap_out) begin
      cap_index_q <= cap_index_q + 1'b1;
    end
  end

  // Hold a power restart until the next output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_sticky_q <= 1'b0;
    end else if (s1_valid_q) begin
      pwr_sticky_q <= (s1_mark_q || pwr_sticky_q) && !emit;
    end
  end

  // Register the output sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid_q   <= 1'b0;
      o_restart_q <= 1'b0;
      o_cap_q     <= 1'b0;
      o_last_q    <= 1'b0;
    end else begin
      o_valid_q   <= emit;
      o_restart_q <= emit && (s1_mark_q || pwr_sticky_q);
      o_cap_q     <= cap_out;
      o_last_q    <= cap_out && (cap_index_q == len_last_q);
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      o_sum_i_q <= total_i;
      o_sum_q_q <= total_q;
      o_index_q <= cap_index_q;
    end
  end

  // Round half up, shift and saturate to four bits
  assign round_add = (shift_q == '0) ? '0 : ROUND_W'(1) <<< (shift_q - 1'b1);
  assign round_i = (ROUND_W'(o_sum_i_q) + round_add) >>> shift_q;
  assign round_q = (ROUND_W'(o_sum_q_q) + round_add) >>> shift_q;
  assign clip_i = (round_i > QUANT_MAX) || (round_i < QUANT_MIN);
  assign clip_q = (round_q > QUANT_MAX) || (round_q < QUANT_MIN);
  assign quant_i = (round_i > QUANT_MAX) ? 4'd7 : (round_i < QUANT_MIN) ? 4'd8 : round_i[IN_CODE_W-1:0];
  assign quant_q = (round_q > QUANT_MAX) ? 4'd7 : (round_q < QUANT_MIN) ? 4'd8 : round_q[IN_CODE_W-1:0];

  // Register the quantized sample for packing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_cap_q  <= 1'b0;
      p_last_q <= 1'b0;
    end else begin
      p_cap_q  <= o_cap_q;
      p_last_q <= o_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (o_cap_q) begin
      p_byte_q  <= {quant_q, quant_i};
      p_sat_q   <= clip_i || clip_q;
      p_index_q <= o_index_q;
    end
  end

  // Count saturated outputs of the capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_count_q <= '0;
    end else if (start_take) begin
      sat_count_q <= '0;
    end else if (p_cap_q && p_sat_q && !(&sat_count_q)) begin
      sat_count_q <= sat_count_q + 1'b1;
    end
  end

  // Pack four samples to a word, sample 0 in the low byte
  always_ff @(posedge clk) begin
    if (p_cap_q) begin
      case (p_index_q[LANE_W-1:0])
        2'd0: pack_q[7:0] <= p_byte_q;
        2'd1: pack_q[15:8] <= p_byte_q;
        2'd2: pack_q[23:16] <= p_byte_q;
        default: ;
      endcase
    end
  end

  assign word_valid = p_cap_q && (p_index_q[LANE_W-1:0] == 2'd3);
  assign word_addr  = SNAP_ADDR_W'(p_index_q[LEN_W-1:LANE_W]);
  assign word_data  = {p_byte_q, pack_q};

  spt_acq_in_ram #(
      .SNAP_WORDS(SNAP_WORDS)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (word_valid),
      .wr_last   (p_last_q),
      .wr_addr   (word_addr),
      .wr_data   (word_data),
      .wr_done   (write_done),
      .rd_en     (snap.rd_en),
      .rd_addr   (SNAP_ADDR_W'(snap.rd_addr)),
      .rd_valid  (snap.rd_valid),
      .rd_data   (snap.rd_data),
      .host_req  (cap.host_req),
      .host_addr (SNAP_ADDR_W'(cap.host_addr)),
      .host_ack  (cap.host_ack),
      .host_valid(cap.host_valid),
      .host_data (cap.host_data)
  );

  spt_acq_in_pwr u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .out_valid  (o_valid_q),
      .out_restart(o_restart_q),
      .sum_i      (o_sum_i_q),
      .sum_q      (o_sum_q_q),
      .pwr_log    (cap.pwr_log),
      .restart    (cap.pwr_restart),
      .mean       (cap.pwr_mean),
      .count      (cap.pwr_count)
  );

  assign cap.busy = busy_q;
  assign cap.snap_valid = snap_valid_q;
  assign cap.snap_len = snap_len_q;
  assign cap.start_sample = start_sample_q;
  assign cap.sat_count = sat_count_q;
  assign cap.sample_count = count_q;
  assign cap.done = done_q;

endmodule
