// Bin records, job summaries and the record stream

module spt_acq_res
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    spt_acq_job_if.observer job,
    spt_acq_bin_if.sink     bin_in,
    spt_acq_res_if.results  seq,
    spt_acq_irq_if.source   irq,

    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast
);

  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam int unsigned ENTRY_W = STREAM_W + 2;
  localparam int unsigned BEAT_INDEX_W = 3;
  localparam int unsigned OUTQ_DEPTH = 4;
  localparam int unsigned OUTQ_PTR_W = $clog2(OUTQ_DEPTH);
  localparam int unsigned OUTQ_LEVEL_W = OUTQ_PTR_W + 1;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned PARTIAL_W = BIN_W + HALF_W;
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(RECORD_BEATS - 1);
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(RECORD_SLOTS);
  localparam logic [SAT_COUNT_W-1:0] SAT_LIMIT = '1;
  localparam logic [CYCLE_COUNT_W-1:0] CYCLE_LIMIT = '1;
  localparam logic [15:0] NO_BIN = 16'hFFFF;

  // Saturating add of two counts
  function automatic logic [SAT_COUNT_W-1:0] add_counts(input logic [SAT_COUNT_W-1:0] a,
                                                        input logic [SAT_COUNT_W-1:0] b);
    logic [SAT_COUNT_W:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[SAT_COUNT_W] ? SAT_LIMIT : s[SAT_COUNT_W-1:0];
  endfunction

  // Job state
  logic                             job_start_q;
  logic        [         TAG_W-1:0] tag_q;
  logic        [              31:0] f0_q;
  logic        [              31:0] df_q;
  logic        [SAMPLE_COUNT_W-1:0] capture_start_q;
  logic        [ CYCLE_COUNT_W-1:0] cycles_q;
  logic        [   SAT_COUNT_W-1:0] code_sat_q;
  logic        [               7:0] cause_q;
  logic                             summary_due_q;

  // Totals of the recorded bins
  logic        [              15:0] recorded_q;
  logic                             best_valid_q;
  logic        [         BIN_W-1:0] best_bin_q;
  logic        [        CELL_W-1:0] best_max_q;
  logic        [        CELL_W-1:0] best_mean_q;
  logic        [  CELL_INDEX_W-1:0] best_index_q;
  logic                             best_detected_q;
  logic        [   SAT_COUNT_W-1:0] total_fwd_q;
  logic        [   SAT_COUNT_W-1:0] total_mul_q;
  logic        [   SAT_COUNT_W-1:0] total_inv_q;

  // Staged bin record and its Doppler word
  logic                             staged_q;
  logic                             staged_new_q;
  logic        [               2:0] doppler_wait_q;
  bin_result_t                      staged_result_q;
  logic        [     PARTIAL_W-1:0] doppler_low_q;
  logic        [        HALF_W-1:0] doppler_high_q;
  logic        [              31:0] doppler_step_q;
  logic        [              31:0] doppler_q;

  // Record writer
  logic                             writing_q;
  logic                             writing_bin_q;
  logic        [  BEAT_INDEX_W-1:0] beat_q;
  logic        [ CYCLE_COUNT_W-1:0] summary_cycles_q;
  logic                             start_bin;
  logic                             start_summary;
  logic                             summary_written;
  logic        [      STREAM_W-1:0] beat_data;
  logic        [      STREAM_W-1:0] bin_beat;
  logic        [      STREAM_W-1:0] summary_beat;
  logic        [              15:0] best_bin_field;
  logic                             summary_detected;
  logic                             done_pulse_q;
  logic                             detect_pulse_q;
  logic                             parity_pulse_q;

  // Credits and occupancy
  logic        [      CREDIT_W-1:0] reserved_q;
  logic        [      CREDIT_W-1:0] held_bins_q;
  logic                             held_summary_q;
  logic        [      CREDIT_W-1:0] reserved_next;
  logic        [      CREDIT_W-1:0] held_bins_next;
  logic                             credit_avail_q;
  logic                             summary_due_next;
  logic                             bin_leaves;
  logic                             summary_leaves;

  // FIFO RAM and output queue
  logic                             ram_en;
  logic                             ram_we;
  logic        [         PTR_W-1:0] ram_addr;
  logic        [       ENTRY_W-1:0] ram_wdata;
  logic        [       ENTRY_W-1:0] ram_rdata;
  logic        [         PTR_W-1:0] wr_ptr_q;
  logic        [         PTR_W-1:0] rd_ptr_q;
  logic        [       LEVEL_W-1:0] filled_q;
  logic                             rd_go;
  logic                             rd_inflight_q;
  logic        [      STREAM_W-1:0] outq_data_q      [OUTQ_DEPTH];
  logic                             outq_last_q      [OUTQ_DEPTH];
  logic                             outq_bin_q       [OUTQ_DEPTH];
  logic        [    OUTQ_PTR_W-1:0] outq_head_q;
  logic        [    OUTQ_PTR_W-1:0] outq_tail_q;
  logic        [  OUTQ_LEVEL_W-1:0] outq_level_q;
  logic                             outq_pop;

  // Follow the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_start_q   <= 1'b0;
      summary_due_q <= 1'b0;
    end else begin
      job_start_q <= seq.job_start;
      if (seq.job_end) begin
        summary_due_q <= 1'b1;
      end else if (start_summary) begin
        summary_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq.job_start) begin
      capture_start_q <= seq.capture_start;
      cycles_q <= CYCLE_COUNT_W'(1);
    end else if (cycles_q != CYCLE_LIMIT) begin
      cycles_q <= cycles_q + 1'b1;
    end
    if (job_start_q) begin
      tag_q <= job.current.tag;
      f0_q  <= job.current.f0;
      df_q  <= job.current.df;
    end
    if (seq.job_start) begin
      code_sat_q <= '0;
    end else if (seq.code_sat_valid) begin
      code_sat_q <= seq.code_sat;
    end
    if (seq.job_end) begin
      cause_q <= 8'(seq.cause);
    end
  end

  // Sum up the bins from their staged results
  always_ff @(posedge clk) begin
    if (seq.job_start) begin
      recorded_q   <= '0;
      best_valid_q <= 1'b0;
      total_fwd_q  <= '0;
      total_mul_q  <= '0;
      total_inv_q  <= '0;
    end else if (staged_new_q) begin
      recorded_q  <= recorded_q + 1'b1;
      total_fwd_q <= add_counts(total_fwd_q, staged_result_q.sat_fwd);
      total_mul_q <= add_counts(total_mul_q, staged_result_q.sat_mul);
      total_inv_q <= add_counts(total_inv_q, staged_result_q.sat_inv);
      if (!best_valid_q || (staged_result_q.max_value > best_max_q)) begin
        best_valid_q <= 1'b1;
        best_bin_q <= staged_result_q.bin;
        best_max_q <= staged_result_q.max_value;
        best_mean_q <= staged_result_q.mean;
        best_index_q <= staged_result_q.max_index;
        best_detected_q <= staged_result_q.detected;
      end
    end
  end

  // Stage the bin result and form its Doppler word in four steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= 1'b0;
      staged_new_q <= 1'b0;
      doppler_wait_q <= '0;
    end else begin
      staged_new_q <= bin_in.valid;
      if (bin_in.valid) begin
        staged_q <= 1'b1;
        doppler_wait_q <= 3'd4;
      end else begin
        if (start_bin) begin
          staged_q <= 1'b0;
        end
        if (doppler_wait_q != '0) begin
          doppler_wait_q <= doppler_wait_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bin_in.valid) begin
      staged_result_q <= bin_in.result;
    end
    doppler_low_q <= staged_result_q.bin * df_q[HALF_W-1:0];
    doppler_high_q <= HALF_W'(staged_result_q.bin * df_q[31:HALF_W]);
    doppler_step_q <= 32'(doppler_low_q) + {doppler_high_q, {HALF_W{1'b0}}};
    doppler_q <= f0_q + doppler_step_q;
  end

  // Lay out the beats
  always_comb begin
    case (beat_q)
      3'd0:
      bin_beat = {
        REC_TYPE_BIN,
        6'd0,
        staged_result_q.cell_saturated,
        staged_result_q.detected,
        tag_q,
        16'(staged_result_q.bin),
        staged_result_q.max_index
      };
      3'd1: bin_beat = {doppler_q, staged_result_q.max_value};
      3'd2: bin_beat = {staged_result_q.left, staged_result_q.right};
      3'd3: bin_beat = {staged_result_q.second_value, staged_result_q.mean};
      default:
      bin_beat = {
        staged_result_q.second_index,
        staged_result_q.sat_fwd,
        staged_result_q.sat_mul,
        staged_result_q.sat_inv
      };
    endcase
  end

  assign best_bin_field   = best_valid_q ? 16'(best_bin_q) : NO_BIN;
  assign summary_detected = best_valid_q && best_detected_q;

  always_comb begin
    case (beat_q)
      3'd0: summary_beat = {REC_TYPE_SUMMARY, cause_q, tag_q, best_bin_field, recorded_q};
      3'd1: summary_beat = capture_start_q;
      3'd2: summary_beat = {summary_cycles_q, best_valid_q ? best_max_q : '0};
      3'd3:
      summary_beat = {
        best_valid_q ? best_mean_q : '0,
        best_valid_q ? best_index_q : '0,
        7'd0,
        summary_detected,
        8'd0
      };
      default: summary_beat = {code_sat_q, total_fwd_q, total_mul_q, total_inv_q};
    endcase
  end

  assign beat_data = writing_bin_q ? bin_beat : summary_beat;

  // Write a staged bin first; the summary follows the job's last reserved bin
  assign start_bin = !writing_q && staged_q && (doppler_wait_q == '0);
  assign start_summary = !writing_q && !staged_q && !bin_in.valid && summary_due_q
                      && (reserved_q == '0) && !held_summary_q;
  assign summary_written = writing_q && !writing_bin_q && (beat_q == LAST_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      writing_bin_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (start_bin || start_summary) begin
        writing_q <= 1'b1;
        writing_bin_q <= start_bin;
        beat_q <= '0;
      end else if (writing_q) begin
        if (beat_q == LAST_BEAT) begin
          writing_q <= 1'b0;
        end
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Count the summary's cycles to its first beat
  always_ff @(posedge clk) begin
    if (start_summary) begin
      summary_cycles_q <= (cycles_q == CYCLE_LIMIT) ? cycles_q : cycles_q + 1'b1;
    end
  end

  // Announce the summary once it is in the FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pulse_q   <= 1'b0;
      detect_pulse_q <= 1'b0;
      parity_pulse_q <= 1'b0;
    end else begin
      done_pulse_q   <= summary_written;
      detect_pulse_q <= summary_written && summary_detected;
      parity_pulse_q <= summary_written && (cause_q == 8'(CAUSE_PARITY));
    end
  end

  assign seq.summary_done = done_pulse_q;
  assign irq.job_done = done_pulse_q;
  assign irq.detect = detect_pulse_q;
  assign irq.parity = parity_pulse_q;

  // Credits: reserved at a bin's start, held from its result until its last beat leaves
  assign outq_pop = m_axis_tvalid && m_axis_tready;
  assign bin_leaves = outq_pop && outq_last_q[outq_head_q] && outq_bin_q[outq_head_q];
  assign summary_leaves = outq_pop && outq_last_q[outq_head_q] && !outq_bin_q[outq_head_q];

  always_comb begin
    reserved_next = reserved_q + CREDIT_W'(seq.credit_take) - CREDIT_W'(seq.credit_release)
                  - CREDIT_W'(bin_in.valid);
    held_bins_next = held_bins_q + CREDIT_W'(bin_in.valid) - CREDIT_W'(bin_leaves);
  end

  // Hold new bins back while a summary waits, so that it precedes them
  assign summary_due_next = (summary_due_q || seq.job_end) && !start_summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      held_bins_q <= '0;
      held_summary_q <= 1'b0;
      credit_avail_q <= 1'b0;
    end else begin
      reserved_q  <= reserved_next;
      held_bins_q <= held_bins_next;
      if (start_summary) begin
        held_summary_q <= 1'b1;
      end else if (summary_leaves) begin
        held_summary_q <= 1'b0;
      end
      credit_avail_q <= ((reserved_next + held_bins_next) < CREDIT_LIMIT) && !summary_due_next;
    end
  end

  assign seq.credit_avail = credit_avail_q;

  // Writes take the port first, reads fill the output queue
  assign rd_go = !writing_q && (filled_q != '0)
              && ((outq_level_q + OUTQ_LEVEL_W'(rd_inflight_q)) < OUTQ_LEVEL_W'(OUTQ_DEPTH));
  assign ram_en = writing_q || rd_go;
  assign ram_we = writing_q;
  assign ram_addr = writing_q ? wr_ptr_q : rd_ptr_q;
  assign ram_wdata = {writing_bin_q, beat_q == LAST_BEAT, beat_data};

  spt_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      filled_q <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      if (writing_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_go) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      filled_q <= filled_q + LEVEL_W'(writing_q) - LEVEL_W'(rd_go);
      rd_inflight_q <= rd_go;
    end
  end

  // Queue beats for the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outq_head_q  <= '0;
      outq_tail_q  <= '0;
      outq_level_q <= '0;
    end else begin
      if (rd_inflight_q) begin
        outq_tail_q <= outq_tail_q + 1'b1;
      end
      if (outq_pop) begin
        outq_head_q <= outq_head_q + 1'b1;
      end
      outq_level_q <= outq_level_q + OUTQ_LEVEL_W'(rd_inflight_q) - OUTQ_LEVEL_W'(outq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_inflight_q) begin
      outq_data_q[outq_tail_q] <= ram_rdata[STREAM_W-1:0];
      outq_last_q[outq_tail_q] <= ram_rdata[STREAM_W];
      outq_bin_q[outq_tail_q]  <= ram_rdata[STREAM_W+1];
    end
  end

  assign m_axis_tvalid = rst_n && (outq_level_q != '0);
  assign m_axis_tdata  = outq_data_q[outq_head_q];
  assign m_axis_tlast  = outq_last_q[outq_head_q];

endmodule
