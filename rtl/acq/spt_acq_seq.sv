// Acquisition job queue and sequencer

module spt_acq_seq
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768
) (
    input logic                     clk,
    input logic                     rst_n,
          spt_acq_job_if.sequencer  job,
          spt_acq_cap_if.observer   cap,
          spt_acq_snap_if.reader    snap,
          spt_acq_code_if.sequencer code,
          spt_acq_stream_if.source  fwd,
          spt_acq_res_if.sequencer  res,
          spt_acq_bin_if.observer   acc
);

  // The code samples wait as long as a data sample takes through the feeder and the wipe-off
  localparam int unsigned CODE_DELAY = 6;
  localparam int unsigned PENDING_W = 8;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_CANCEL,
    STATE_SUMMARY
  } state_e;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic zero;
    logic negative;
  } code_beat_t;

  state_e state_q;
  logic running_q;
  logic abort_q;
  logic parity_q;
  logic code_done_q;
  logic expect_first_q;
  logic parity_in_q;
  logic [PENDING_W-1:0] pending_q;
  code_beat_t code_q[CODE_DELAY];

  // Queue
  logic [1:0] queue_count;
  logic head_valid;
  logic head_cancelled;
  job_t head_job;
  logic pop;
  logic begin_job;
  logic begin_cancel;
  logic end_job;

  // Feeder and wipe-off
  logic launch;
  logic stop;
  logic frame_start;
  logic finished;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic [1:0] beat_lane;
  logic [NCO_INDEX_W-1:0] beat_index;
  frame_meta_t data_meta;
  logic wipe_valid;
  logic wipe_first;
  logic wipe_last;
  logic signed [WIPE_W-1:0] wipe_i;
  logic signed [WIPE_W-1:0] wipe_q;
  frame_meta_t code_meta;
  code_beat_t code_out;

  // Start or cancel the head job once the previous one has its summary
  assign begin_job = (state_q == STATE_IDLE) && head_valid && !head_cancelled && !job.abort &&
      !cap.busy;
  assign begin_cancel = (state_q == STATE_IDLE) && head_valid && (head_cancelled || job.abort);
  assign pop = (state_q == STATE_SUMMARY) && res.summary_done;

  spt_acq_seq_queue u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (job.push),
      .push_job      (job.job),
      .pop           (pop),
      .cancel_head   (job.abort && state_q == STATE_IDLE),
      .cancel_tail   (job.abort),
      .count         (queue_count),
      .head_valid    (head_valid),
      .head_job      (head_job),
      .head_cancelled(head_cancelled)
  );

  // End the job when every frame it fed is done and the code spectrum is stored
  assign end_job = (state_q == STATE_RUN) && finished && !frame_start && (pending_q == '0) &&
      code_done_q;

  // Step the job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= STATE_IDLE;
      running_q <= 1'b0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          if (begin_job) begin
            state_q   <= STATE_RUN;
            running_q <= 1'b1;
          end else if (begin_cancel) begin
            state_q <= STATE_CANCEL;
          end
        end
        STATE_RUN: begin
          if (end_job) state_q <= STATE_SUMMARY;
        end
        STATE_CANCEL: begin
          state_q <= STATE_SUMMARY;
        end
        default: begin
          if (res.summary_done) begin
            state_q   <= STATE_IDLE;
            running_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Note abort, parity and the stored code spectrum of the running job
  always_ff @(posedge clk) begin
    if (!rst_n || begin_job) begin
      abort_q     <= 1'b0;
      parity_q    <= 1'b0;
      code_done_q <= 1'b0;
    end else if (state_q == STATE_RUN) begin
      if (job.abort) abort_q <= 1'b1;
      if (parity_in_q) parity_q <= 1'b1;
      if (res.code_sat_valid) code_done_q <= 1'b1;
    end
  end

  // Count data frames in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(frame_start) - PENDING_W'(acc.frame_done);
    end
  end

  // Raise the job events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res.job_start      <= 1'b0;
      res.job_end        <= 1'b0;
      res.cause          <= CAUSE_DONE;
      res.capture_start  <= '0;
      code.replica_start <= 1'b0;
    end else begin
      res.job_start      <= begin_job || begin_cancel;
      res.job_end        <= end_job || (state_q == STATE_CANCEL);
      code.replica_start <= begin_job;
      if (begin_job || begin_cancel) res.capture_start <= cap.start_sample;
      if (state_q == STATE_CANCEL) begin
        res.cause <= CAUSE_CANCELLED;
      end else if (end_job) begin
        // An abort that finds no frame in flight ends the job in its own cycle
        res.cause <= parity_q ? CAUSE_PARITY : ((abort_q || job.abort) ? CAUSE_ABORTED : CAUSE_DONE);
      end
    end
  end

  // Take in the replica and delay it to meet the first data block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_first_q <= 1'b0;
      parity_in_q    <= 1'b0;
      for (int i = 0; i < CODE_DELAY; i++) code_q[i] <= '0;
    end else begin
      if (code.replica_start) begin
        expect_first_q <= 1'b1;
      end else if (code.replica_valid) begin
        expect_first_q <= 1'b0;
      end
      parity_in_q <= code.parity_error;
      code_q[0] <= '{
          valid: code.replica_valid,
          first: code.replica_valid && expect_first_q,
          last: code.replica_valid && code.replica_last,
          zero: code.replica_zero,
          negative: code.replica_negative
      };
      for (int i = 1; i < CODE_DELAY; i++) code_q[i] <= code_q[i-1];
    end
  end

  // Launch the data blocks right behind the code frame
  assign launch = (state_q == STATE_RUN) && code_q[0].last && !abort_q && !job.abort &&
      !parity_q && !parity_in_q;
  assign stop = abort_q || parity_q || parity_in_q || (job.abort && state_q == STATE_RUN);

  spt_acq_seq_feed #(
      .N_MAX(N_MAX)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .log_n         (head_job.log_n),
      .padded        (head_job.padded),
      .blocks        (head_job.blocks),
      .bin_count     (head_job.bin_count),
      .f0            (head_job.f0),
      .df            (head_job.df),
      .drift0        (head_job.drift0),
      .drift_step    (head_job.drift_step),
      .scale_data    (head_job.scale_data),
      .prime         (begin_job),
      .launch        (launch),
      .stop          (stop),
      .credit_avail  (res.credit_avail),
      .credit_take   (res.credit_take),
      .credit_release(res.credit_release),
      .frame_start   (frame_start),
      .finished      (finished),
      .snap_rd_en    (snap.rd_en),
      .snap_rd_addr  (snap.rd_addr),
      .beat_valid    (beat_valid),
      .beat_first    (beat_first),
      .beat_last     (beat_last),
      .beat_lane     (beat_lane),
      .beat_index    (beat_index),
      .meta          (data_meta)
  );

  spt_acq_seq_wipe u_wipe (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat_first(beat_first),
      .beat_last (beat_last),
      .beat_lane (beat_lane),
      .beat_index(beat_index),
      .snap_data (snap.rd_data),
      .out_valid (wipe_valid),
      .out_first (wipe_first),
      .out_last  (wipe_last),
      .out_i     (wipe_i),
      .out_q     (wipe_q)
  );

  // Describe the code frame
  always_comb begin
    code_meta       = '0;
    code_meta.kind  = FRAME_CODE;
    code_meta.scale = head_job.scale_code;
  end

  assign code_out = code_q[CODE_DELAY-1];

  // Merge the code frame and the data frames into the forward FFT stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd.valid <= 1'b0;
      fwd.first <= 1'b0;
      fwd.last  <= 1'b0;
      fwd.re    <= '0;
      fwd.im    <= '0;
      fwd.meta  <= '0;
    end else begin
      fwd.valid <= code_out.valid || wipe_valid;
      fwd.first <= code_out.first || wipe_first;
      fwd.last  <= code_out.last || wipe_last;
      if (code_out.valid) begin
        fwd.re <= code_out.zero ? '0 : (code_out.negative ? -FFT_W'(REPLICA_LEVEL) : FFT_W'(REPLICA_LEVEL));
        fwd.im <= '0;
      end else begin
        fwd.re <= FFT_W'(wipe_i);
        fwd.im <= FFT_W'(wipe_q);
      end
      if (code_out.first) begin
        fwd.meta <= code_meta;
      end else if (wipe_first) begin
        fwd.meta <= data_meta;
      end
    end
  end

  assign fwd.sat_count   = '0;
  assign job.queued      = queue_count;
  assign job.running     = running_q;
  assign job.running_tag = head_job.tag;
  assign job.running_bin = data_meta.bin;
  assign job.current     = head_job;

endmodule
