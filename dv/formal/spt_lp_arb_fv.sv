// Formal harness of the loop-processor arbiter

module spt_lp_arb_fv
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [     NUM_ENGINES-1:0] request,
    input logic                        enable,
    input logic [CHANNEL_W-SLOT_W-1:0] watch
);

  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;

  logic                start_q = 1'b1;
  logic [ENGINE_W-1:0] watch_q;
  logic                grant_valid;
  logic [ENGINE_W-1:0] grant_engine;

  // Start in reset and follow one engine throughout
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    watch_q <= watch;
  end
  m_start : assume property (@(posedge clk) !start_q || !rst_n);
  m_watch : assume property (@(posedge clk) start_q || (watch == watch_q));

  spt_lp_arb #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .enable      (enable),
      .grant_valid (grant_valid),
      .grant_engine(grant_engine)
  );

  spt_lp_arb_props #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_props (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .enable      (enable),
      .grant_valid (grant_valid),
      .grant_engine(grant_engine),
      .watch       (watch)
  );

endmodule
