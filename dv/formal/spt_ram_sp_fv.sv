// Formal harness of the RAM wrapper

module spt_ram_sp_fv #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned LANES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        LANES-1:0] lanes,
    input logic [$clog2(DEPTH)-1:0] watch_addr
);

  localparam int unsigned STRIDE = WIDTH / LANES;

  logic                     start_q = 1'b1;
  logic [$clog2(DEPTH)-1:0] watch_q;
  logic [        WIDTH-1:0] wdata;
  logic [        WIDTH-1:0] rdata;

  // Start in reset and follow one address throughout
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    watch_q <= watch_addr;
  end
  m_start : assume property (@(posedge clk) !start_q || !rst_n);
  m_watch : assume property (@(posedge clk) start_q || (watch_addr == watch_q));

  // Spread the free bits over the word
  always_comb begin
    wdata = '0;
    for (int i = 0; i < LANES; i++) begin
      wdata[i*STRIDE] = lanes[i];
    end
  end

  spt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  spt_ram_sp_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .en        (en),
      .we        (we),
      .addr      (addr),
      .wdata     (wdata),
      .rdata     (rdata),
      .watch_addr(watch_addr)
  );

endmodule
