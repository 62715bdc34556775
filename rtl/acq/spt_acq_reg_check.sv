// Acquisition command range checks

module spt_acq_reg_check
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768,
    parameter int unsigned SNAP_SAMPLES = 131072,
    localparam int unsigned NEED_LEN_W = K_W + 1 + LOG_N_MAX_LIMIT
) (
    input logic clk,
    input logic rst_n,

    input logic [       M_W-1:0] m,
    input logic [CODE_LEN_W-1:0] code_len,
    input logic [          31:0] code_step,
    input logic [   LOG_N_W-1:0] log_n,
    input logic                  padded,
    input logic [       K_W-1:0] blocks,
    input logic [     BIN_W-1:0] bin_count,
    input logic [    EXCL_W-1:0] excl,
    input logic [          17:0] cap_len,
    input logic [          31:0] cap_rate,

    output logic                  job_ok,
    output logic [NEED_LEN_W-1:0] job_need_len,
    output logic                  cap_ok
);

  localparam int unsigned LOG_N_LIMIT = $clog2(N_MAX);

  logic         mode_bad;
  logic         code_len_bad;
  logic         step_bad;
  logic         log_n_bad;
  logic         count_bad;
  logic [K_W:0] block_span;
  logic         cap_len_bad;
  logic         rate_bad;

  // Check the staged job against the fixed limits
  assign mode_bad = m[0] || (m > M_W'(M_MAX));
  assign code_len_bad = (code_len == '0) || (code_len > CODE_LEN_W'(MAX_CODE_LEN));
  assign step_bad = (code_step == '0);
  assign log_n_bad = (log_n < LOG_N_W'(LOG_N_MIN)) || (log_n > LOG_N_W'(LOG_N_LIMIT));
  assign count_bad = (blocks == '0) || (bin_count == '0) || (excl == '0);

  // Count the snapshot samples the job reads
  assign block_span = {1'b0, blocks} + (K_W + 1)'(padded);

  // Check the capture settings
  assign cap_len_bad = (cap_len[1:0] != 2'b00) || (cap_len == '0)
      || (19'(cap_len) > 19'(SNAP_SAMPLES));
  assign rate_bad = (cap_rate < RATE_MIN);

  // Register the results, ready long before a command can follow a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ok <= 1'b0;
      job_need_len <= '0;
      cap_ok <= 1'b0;
    end else begin
      job_ok <= !(mode_bad || code_len_bad || step_bad || log_n_bad || count_bad);
      job_need_len <= NEED_LEN_W'(block_span) << log_n;
      cap_ok <= !(cap_len_bad || rate_bad);
    end
  end

endmodule
