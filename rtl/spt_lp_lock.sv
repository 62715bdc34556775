// Lock time of measurement records

module spt_lp_lock
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    // A record of the fixed pipeline with its monitor answer
    input logic                    in_valid,
    input logic                    in_marker,
    input logic [   CHANNEL_W-1:0] in_channel,
    input logic [SAMPLE_TAG_W-1:0] in_sample,
    input logic                    in_code_lock,
    input logic                    in_lock_rise,

    // Samples since the dump that set code lock, LOCK_LATENCY cycles after a marker
    output logic [LOCK_TIME_W-1:0] lock_time
);

  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);

  logic                    write_q;
  logic                    read_q;
  logic [      ADDR_W-1:0] channel_q;
  logic [SAMPLE_TAG_W-1:0] sample_q    [2];
  logic                    locked_q    [4];
  logic [SAMPLE_TAG_W-1:0] rise_sample;
  logic [SAMPLE_TAG_W-1:0] elapsed;

  // Register the record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      write_q <= in_valid && !in_marker && in_lock_rise;
      read_q  <= in_valid && in_marker;
    end
  end

  always_ff @(posedge clk) begin
    channel_q   <= ADDR_W'(in_channel);
    sample_q[0] <= in_sample;
    sample_q[1] <= sample_q[0];
    locked_q[0] <= in_marker && in_code_lock;
    for (int s = 1; s < 4; s++) begin
      locked_q[s] <= locked_q[s-1];
    end
  end

  // Note the dump that set reported code lock, or read it for a marker
  spt_ram_sp #(
      .WIDTH(SAMPLE_TAG_W),
      .DEPTH(NUM_CHANNELS)
  ) u_rise (
      .clk  (clk),
      .en   (write_q || read_q),
      .we   (write_q),
      .addr (channel_q),
      .wdata(sample_q[0]),
      .rdata(rise_sample)
  );

  // S minus the tag of that dump, modulo 2^41
  spt_lp_add #(
      .WIDTH   (SAMPLE_TAG_W),
      .SUBTRACT(1'b1)
  ) u_elapsed (
      .clk(clk),
      .a  (sample_q[1]),
      .b  (rise_sample),
      .sum(elapsed)
  );

  // Clamp, and give 0 without code lock
  always_ff @(posedge clk) begin
    if (!locked_q[3]) begin
      lock_time <= '0;
    end else if (elapsed[SAMPLE_TAG_W-1:LOCK_TIME_W] != '0) begin
      lock_time <= '1;
    end else begin
      lock_time <= elapsed[LOCK_TIME_W-1:0];
    end
  end

endmodule
