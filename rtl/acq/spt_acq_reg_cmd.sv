// Acquisition command sequencer

module spt_acq_reg_cmd
  import spt_acq_pkg::*;
#(
    parameter int unsigned NEED_LEN_W = K_W + 1 + LOG_N_MAX_LIMIT
) (
    input logic clk,
    input logic rst_n,

    input  logic       launch,
    input  logic [3:0] launch_bits,
    output logic       busy,

    input logic                  capture_busy,
    input logic                  snap_valid,
    input logic [          17:0] snap_len,
    input logic [          17:0] capture_len,
    input logic [           1:0] jobs_queued,
    input logic                  job_ok,
    input logic [NEED_LEN_W-1:0] job_need_len,
    input logic                  cap_ok,

    output logic    abort,
    output logic    capture,
    output logic    push,
    output logic    pwr_restart,
    output logic    refuse,
    output refuse_e refuse_cause
);

  // Wait between two commands of one write, so that every unit has
  // answered the first before the second is checked (one cycle to take the
  // pulse, one to update its status, one to sample it here, one spare).
  localparam int unsigned COMMAND_GAP = 4;
  localparam int unsigned GAP_W = $clog2(COMMAND_GAP + 1);

  logic    [      3:0] pending_q;
  logic    [GAP_W-1:0] gap_q;
  logic                capture_busy_q;
  logic                snap_valid_q;
  logic    [     17:0] snap_len_q;
  logic    [     17:0] capture_len_q;
  logic    [      1:0] jobs_queued_q;
  logic                step;
  logic    [     17:0] have_len;
  refuse_e             capture_refusal;
  refuse_e             start_refusal;

  // Sample the status of the other units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_busy_q <= 1'b0;
      snap_valid_q   <= 1'b0;
      jobs_queued_q  <= '0;
    end else begin
      capture_busy_q <= capture_busy;
      snap_valid_q   <= snap_valid;
      jobs_queued_q  <= jobs_queued;
    end
  end

  always_ff @(posedge clk) begin
    snap_len_q <= snap_len;
    capture_len_q <= capture_len;
  end

  // Check a capture
  always_comb begin
    if (capture_busy_q) begin
      capture_refusal = REFUSE_CAP_ACTIVE;
    end else if (jobs_queued_q != '0) begin
      capture_refusal = REFUSE_CAP_JOBS;
    end else if (!cap_ok) begin
      capture_refusal = REFUSE_CAP_CONFIG;
    end else begin
      capture_refusal = REFUSE_NONE;
    end
  end

  // Check a job against the snapshot it will read
  assign have_len = capture_busy_q ? capture_len_q : snap_len_q;

  always_comb begin
    if (jobs_queued_q == 2'(JOB_QUEUE_DEPTH)) begin
      start_refusal = REFUSE_BUSY;
    end else if (!snap_valid_q && !capture_busy_q) begin
      start_refusal = REFUSE_NO_SNAPSHOT;
    end else if (!job_ok || (job_need_len > NEED_LEN_W'(have_len))) begin
      start_refusal = REFUSE_CONFIG;
    end else begin
      start_refusal = REFUSE_NONE;
    end
  end

  // Act on one command bit at a time
  assign step = (gap_q == '0);
  assign busy = (pending_q != '0) || !step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      gap_q <= '0;
      abort <= 1'b0;
      capture <= 1'b0;
      push <= 1'b0;
      pwr_restart <= 1'b0;
      refuse <= 1'b0;
      refuse_cause <= REFUSE_NONE;
    end else begin
      abort <= 1'b0;
      capture <= 1'b0;
      push <= 1'b0;
      pwr_restart <= 1'b0;
      refuse <= 1'b0;

      if (launch) begin
        pending_q <= launch_bits;
        gap_q <= '0;
      end else if (!step) begin
        gap_q <= gap_q - 1'b1;
      end else if (pending_q[CMD_ABORT]) begin
        pending_q[CMD_ABORT] <= 1'b0;
        abort <= 1'b1;
        gap_q <= GAP_W'(COMMAND_GAP);
      end else if (pending_q[CMD_CAPTURE]) begin
        pending_q[CMD_CAPTURE] <= 1'b0;
        gap_q <= GAP_W'(COMMAND_GAP);
        if (capture_refusal == REFUSE_NONE) begin
          capture <= 1'b1;
        end else begin
          refuse <= 1'b1;
          refuse_cause <= capture_refusal;
        end
      end else if (pending_q[CMD_START]) begin
        pending_q[CMD_START] <= 1'b0;
        gap_q <= GAP_W'(COMMAND_GAP);
        if (start_refusal == REFUSE_NONE) begin
          push <= 1'b1;
        end else begin
          refuse <= 1'b1;
          refuse_cause <= start_refusal;
        end
      end else if (pending_q[CMD_PWR_RESTART]) begin
        pending_q[CMD_PWR_RESTART] <= 1'b0;
        pwr_restart <= 1'b1;
        gap_q <= GAP_W'(COMMAND_GAP);
      end
    end
  end

endmodule
