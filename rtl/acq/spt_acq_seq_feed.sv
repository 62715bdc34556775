// Data block feeder

module spt_acq_seq_feed
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [    LOG_N_W-1:0] log_n,
    input  logic                          padded,
    input  logic        [        K_W-1:0] blocks,
    input  logic        [      BIN_W-1:0] bin_count,
    input  logic        [           31:0] f0,
    input  logic        [           31:0] df,
    input  logic        [           31:0] drift0,
    input  logic        [           31:0] drift_step,
    input  logic        [           15:0] scale_data,
    input  logic                          prime,
    input  logic                          launch,
    input  logic                          stop,
    input  logic                          credit_avail,
    output logic                          credit_take,
    output logic                          credit_release,
    output logic                          frame_start,
    output logic                          finished,
    output logic                          snap_rd_en,
    output logic        [           15:0] snap_rd_addr,
    output logic                          beat_valid,
    output logic                          beat_first,
    output logic                          beat_last,
    output logic        [            1:0] beat_lane,
    output logic        [NCO_INDEX_W-1:0] beat_index,
    output frame_meta_t                   meta
);

  localparam int unsigned BEAT_W = $clog2(2 * N_MAX);
  localparam int unsigned WORD_ADDR_W = 16;
  localparam int unsigned HALF_W = OFFSET_ACC_W / 2;
  localparam logic [OFFSET_ACC_W-1:0] OFFSET_ROUND = OFFSET_ACC_W'(1) << (DRIFT_FRAC - 1);

  // Job constants
  logic [BEAT_W-1:0] beat_mask_q;
  logic [CELL_INDEX_W-1:0] cell_mask_q;
  logic [WORD_ADDR_W-1:0] block_words_q;
  logic [LOG_N_W-1:0] log_n_q;

  // Next block to feed
  logic [BIN_W-1:0] next_bin_q;
  logic [K_W-1:0] next_block_q;
  logic [31:0] next_doppler_q;
  logic [31:0] next_drift_q;
  logic [31:0] next_phase_q;
  logic [31:0] block_step_q;
  logic [WORD_ADDR_W-1:0] next_word_q;
  logic [HALF_W-1:0] offset_low_q;
  logic [HALF_W-1:0] offset_high_q;
  logic offset_carry_q;
  logic advance_q;
  logic advance_high_q;
  logic next_is_last_block;
  logic next_is_last_bin;
  logic [CELL_INDEX_W-1:0] next_offset;
  logic [OFFSET_ACC_W-1:0] drift_wide;

  // Frame being fed
  logic launched_q;
  logic all_fed_q;
  logic bin_open_q;
  logic frame_valid_q;
  logic [BEAT_W-1:0] beat_q;
  logic [31:0] phase_q;
  logic [31:0] doppler_q;
  logic [WORD_ADDR_W-1:0] word_q;
  logic frame_last;
  logic frame_free;
  logic start;
  logic halt;

  assign next_is_last_block = (next_block_q == blocks - 1'b1);
  assign next_is_last_bin = (next_bin_q == bin_count - 1'b1);
  assign next_offset = CELL_INDEX_W'({offset_high_q, offset_low_q} >> DRIFT_FRAC);
  assign drift_wide = OFFSET_ACC_W'($signed(next_drift_q));

  // Decide the next frame at the last beat of the previous one
  assign frame_last = frame_valid_q && (beat_q == beat_mask_q);
  assign frame_free = !frame_valid_q || frame_last;
  assign start = (launch || launched_q) && frame_free && !all_fed_q && !stop &&
      (next_block_q != '0 || credit_avail);
  assign halt = stop && frame_free && bin_open_q;

  // Take the job's constants
  always_ff @(posedge clk) begin
    if (prime) begin
      log_n_q       <= log_n;
      beat_mask_q   <= BEAT_W'((32'd1 << (log_n + LOG_N_W'(padded))) - 1);
      cell_mask_q   <= CELL_INDEX_W'((32'd1 << log_n) - 1);
      block_words_q <= WORD_ADDR_W'(32'd1 << (log_n - 2));
    end
  end

  // Track the job's feeding state
  always_ff @(posedge clk) begin
    if (!rst_n || prime) begin
      launched_q     <= 1'b0;
      all_fed_q      <= 1'b0;
      bin_open_q     <= 1'b0;
      frame_valid_q  <= 1'b0;
      credit_release <= 1'b0;
      frame_start    <= 1'b0;
      advance_q      <= 1'b0;
      advance_high_q <= 1'b0;
    end else begin
      if (launch) launched_q <= 1'b1;
      frame_start    <= start;
      credit_release <= halt;
      advance_q      <= start;
      advance_high_q <= advance_q && !next_is_last_block;
      if (start) begin
        frame_valid_q <= 1'b1;
        all_fed_q     <= next_is_last_block && next_is_last_bin;
        bin_open_q    <= !next_is_last_block;
      end else if (frame_last) begin
        frame_valid_q <= 1'b0;
      end
      if (halt) bin_open_q <= 1'b0;
    end
  end

  // Step to the following block, or to the next bin after its last block
  always_ff @(posedge clk) begin
    if (prime) begin
      next_bin_q     <= '0;
      next_block_q   <= '0;
      next_doppler_q <= f0;
      next_drift_q   <= drift0;
      next_phase_q   <= '0;
      next_word_q    <= '0;
      offset_low_q   <= OFFSET_ROUND[HALF_W-1:0];
      offset_high_q  <= '0;
      offset_carry_q <= 1'b0;
    end else if (advance_q) begin
      if (next_is_last_block) begin
        next_bin_q     <= next_bin_q + 1'b1;
        next_block_q   <= '0;
        next_doppler_q <= next_doppler_q + df;
        next_drift_q   <= next_drift_q + drift_step;
        next_phase_q   <= '0;
        next_word_q    <= '0;
        offset_low_q   <= OFFSET_ROUND[HALF_W-1:0];
        offset_high_q  <= '0;
      end else begin
        next_block_q <= next_block_q + 1'b1;
        next_phase_q <= next_phase_q + block_step_q;
        next_word_q <= next_word_q + block_words_q;
        {offset_carry_q, offset_low_q} <= {1'b0, offset_low_q} + {1'b0, drift_wide[HALF_W-1:0]};
      end
    end else if (advance_high_q) begin
      // Finish the wide offset add one cycle later to keep the carry chain short
      offset_high_q <= offset_high_q + drift_wide[OFFSET_ACC_W-1:HALF_W] + HALF_W'(offset_carry_q);
    end
  end

  // Compute the phase step of one block
  always_ff @(posedge clk) begin
    block_step_q <= next_doppler_q << log_n_q;
  end

  // Describe the frame as it starts
  always_ff @(posedge clk) begin
    if (!rst_n || prime) begin
      meta <= '0;
    end else if (start) begin
      meta.kind        <= FRAME_DATA;
      meta.bin         <= next_bin_q;
      meta.block       <= next_block_q;
      meta.first_block <= (next_block_q == '0);
      meta.last_block  <= next_is_last_block;
      meta.last_bin    <= next_is_last_bin;
      meta.scale       <= scale_data;
      meta.offset      <= next_offset & cell_mask_q;
      meta.sat_fwd     <= '0;
      meta.sat_mul     <= '0;
    end
  end

  // Count beats, step the phase and address the snapshot words
  always_ff @(posedge clk) begin
    if (start) begin
      beat_q    <= '0;
      phase_q   <= next_phase_q;
      doppler_q <= next_doppler_q;
      word_q    <= next_word_q;
    end else if (frame_valid_q) begin
      beat_q  <= beat_q + 1'b1;
      phase_q <= phase_q + doppler_q;
      if (beat_q[1:0] == 2'd0) word_q <= word_q + 1'b1;
    end
  end

  // Take the bin's credit in the cycle that sees it
  assign credit_take  = start && (next_block_q == '0);

  assign snap_rd_en   = frame_valid_q && (beat_q[1:0] == 2'd0);
  assign snap_rd_addr = word_q;
  assign beat_valid   = frame_valid_q;
  assign beat_first   = frame_valid_q && (beat_q == '0);
  assign beat_last    = frame_last;
  assign beat_lane    = beat_q[1:0];
  assign beat_index   = phase_q[31-:NCO_INDEX_W];
  assign finished     = !frame_valid_q && (all_fed_q || stop);

endmodule
