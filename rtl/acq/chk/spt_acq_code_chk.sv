// Code bank and replica checker

module spt_acq_code_chk
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // running job
    input logic               job_bank,
    input logic [LOG_N_W-1:0] job_log_n,
    input logic               job_padded,

    // replica stream
    input logic replica_start,
    input logic replica_busy,
    input logic replica_valid,
    input logic replica_zero,
    input logic replica_negative,
    input logic replica_last,
    input logic parity_error,

    // host access
    input logic                        host_req,
    input logic                        host_we,
    input logic                        host_bank,
    input logic [CODE_WORD_ADDR_W-1:0] host_addr,
    input logic                        host_ack,
    input logic                        host_rvalid
);

  localparam int unsigned REPLICA_LATENCY = 4;
  localparam int unsigned HOST_LATENCY = 2;
  localparam int unsigned BEAT_W = LOG_L_MAX_LIMIT + 1;

  logic              bank_q;
  logic [BEAT_W-1:0] length_q;
  logic [BEAT_W-1:0] half_q;
  logic              padded_q;
  logic [BEAT_W-1:0] beat_q;

  // Track the job and the beats of its replica
  always_ff @(posedge clk) begin
    if (replica_start) begin
      bank_q   <= job_bank;
      padded_q <= job_padded;
      half_q   <= BEAT_W'(1) << job_log_n;
      length_q <= BEAT_W'(1) << (job_log_n + LOG_N_W'(job_padded));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || replica_start) begin
      beat_q <= '0;
    end else if (replica_valid) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Stream starts at a fixed offset and runs without a gap
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) replica_start |-> !replica_busy);

  a_start_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      replica_start |-> !replica_valid [* REPLICA_LATENCY] ##1 replica_valid);

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) replica_valid && !replica_last |=> replica_valid);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      replica_valid |-> replica_last == (beat_q == length_q - 1'b1));

  a_zero_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      replica_valid |-> replica_zero == (padded_q && (beat_q >= half_q)));

  a_zero_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) replica_zero |-> !replica_negative);

  a_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) replica_valid |-> replica_busy);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) replica_valid && replica_last |=> !replica_busy);

  a_parity_on_code :
  assert property (@(posedge clk) disable iff (!rst_n) parity_error |-> replica_valid && !replica_zero);

  // Host served at once unless the replica holds its bank
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack |-> host_req);

  a_ack_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ack && replica_busy |-> host_bank != bank_q);

  a_ack_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req && !(replica_busy && (host_bank == bank_q)) |-> host_ack);

  a_host_addr :
  assert property (@(posedge clk) disable iff (!rst_n) host_req |-> host_addr < CODE_WORD_ADDR_W'(CODE_WORDS));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) host_ack && !host_we |-> ##HOST_LATENCY host_rvalid);

  a_rvalid_source :
  assert property (@(posedge clk) disable iff (!rst_n) host_rvalid |-> $past(
      host_ack && !host_we, HOST_LATENCY
  ));

endmodule
