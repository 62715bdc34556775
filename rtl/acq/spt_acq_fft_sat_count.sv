// Saturation count of one frame in one FFT operation

module spt_acq_fft_sat_count
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   clear,
    input logic [            1:0] events,
    input logic                   carry_valid,
    input logic [SAT_COUNT_W-1:0] carry,

    output logic [SAT_COUNT_W-1:0] count_next,
    output logic [SAT_COUNT_W-1:0] count
);

  localparam logic [SAT_COUNT_W-1:0] COUNT_MAX = '1;

  logic [SAT_COUNT_W-1:0] base;
  logic [SAT_COUNT_W-1:0] added;
  logic [SAT_COUNT_W+1:0] total;

  // Add the events and the upstream total, stopping at the maximum
  assign base = clear ? '0 : count;
  assign added = carry_valid ? carry : '0;
  assign total = {2'b00, base} + {2'b00, added} + (SAT_COUNT_W + 2)'(events);
  assign count_next = (total[SAT_COUNT_W+1:SAT_COUNT_W] != 2'b00) ? COUNT_MAX : total[SAT_COUNT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

endmodule
