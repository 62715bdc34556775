// Loop-processor arbiter fairness checker

module spt_lp_arb_props
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [     NUM_ENGINES-1:0] request,
    input logic                        enable,
    input logic                        grant_valid,
    input logic [CHANNEL_W-SLOT_W-1:0] grant_engine,

    // engine to follow
    input logic [CHANNEL_W-SLOT_W-1:0] watch
);

  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;
  localparam int unsigned COUNT_W = $clog2(NUM_ENGINES + 1);

  logic                   watch_present;
  logic                   grant_present;
  logic [NUM_ENGINES-1:0] request_q;
  logic                   enable_q;
  logic                   waiting;
  logic                   waited_q;
  logic                   served;
  logic                   passed;
  logic [    COUNT_W-1:0] others_q;

  // Remember what the last choice saw
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
      enable_q  <= 1'b0;
    end else begin
      request_q <= request;
      enable_q  <= enable;
    end
  end

  // Engine numbers that exist in this build
  assign watch_present = ({1'b0, watch} < (ENGINE_W + 1)'(NUM_ENGINES));
  assign grant_present = ({1'b0, grant_engine} < (ENGINE_W + 1)'(NUM_ENGINES));

  // Count grants to others while the followed engine waits
  assign waiting = watch_present && request[watch];
  assign served  = grant_valid && (grant_engine == watch);
  assign passed  = grant_valid && (grant_engine != watch) && waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
      others_q <= '0;
    end else begin
      waited_q <= waiting;
      if (!waiting || served) begin
        others_q <= '0;
      end else if (passed) begin
        others_q <= others_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Waiting engine passed over at most NUM_ENGINES-1 times
  a_fair : assert property (@(posedge clk) !rst_n || (others_q < COUNT_W'(NUM_ENGINES)));

  // Grants go to an engine that asked, while enabled
  a_grant : assert property (@(posedge clk) !rst_n || !grant_valid
                             || (grant_present
                                 && enable_q && request_q[grant_engine]));
`else
  a_fair : assert property (@(posedge clk) disable iff (!rst_n) others_q < COUNT_W'(NUM_ENGINES));

  a_grant : assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_present && enable_q && request_q[grant_engine]);
`endif

endmodule
