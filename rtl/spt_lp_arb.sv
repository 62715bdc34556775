// Round-robin choice of the next engine to read

module spt_lp_arb
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENGINES-1:0] request,
    input logic                   enable,

    output logic                        grant_valid,
    output logic [CHANNEL_W-SLOT_W-1:0] grant_engine
);

  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;

  localparam int unsigned MAX_ENGINES = 1 << ENGINE_W;

  logic [   ENGINE_W-1:0] last_q;
  logic [MAX_ENGINES-1:0] padded;
  logic                   pick_valid;
  logic [   ENGINE_W-1:0] pick;

  assign padded = MAX_ENGINES'(request);

  // First requester after the last grant, the last grant itself last
  always_comb begin
    int unsigned candidate;
    pick_valid = 1'b0;
    pick       = last_q;
    for (int unsigned step = NUM_ENGINES; step >= 1; step--) begin
      candidate = int'(last_q) + step;
      if (candidate >= NUM_ENGINES) begin
        candidate = candidate - NUM_ENGINES;
      end
      if (padded[ENGINE_W'(candidate)]) begin
        pick_valid = 1'b1;
        pick       = ENGINE_W'(candidate);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid  <= 1'b0;
      grant_engine <= '0;
      last_q       <= ENGINE_W'(NUM_ENGINES - 1);
    end else begin
      grant_valid <= enable && pick_valid;
      if (enable && pick_valid) begin
        grant_engine <= pick;
        last_q       <= pick;
      end
    end
  end

endmodule
