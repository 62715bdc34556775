// RAM wrapper read-after-write checker

module spt_ram_sp_props #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata,

    // address to follow, held while out of reset
    input logic [$clog2(DEPTH)-1:0] watch_addr
);

  logic             hit;
  logic             written_q;
  logic [WIDTH-1:0] data_q;
  logic             due_q;
  logic             read;
  logic             read_seen_q;
  logic             read_q;
  logic [WIDTH-1:0] rdata_q;

  // Note the last word written to the followed address
  assign hit  = en && (addr == watch_addr);
  assign read = en && !we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q   <= 1'b0;
      due_q       <= 1'b0;
      read_seen_q <= 1'b0;
      read_q      <= 1'b0;
    end else begin
      written_q   <= written_q || (hit && we);
      due_q       <= hit && !we && written_q;
      read_seen_q <= read_seen_q || read_q;
      read_q      <= read;
    end
  end

  // Keep the data of the last read
  always_ff @(posedge clk) begin
    rdata_q <= rdata;
  end

  always_ff @(posedge clk) begin
    if (hit && we) begin
      data_q <= wdata;
    end
  end

`ifdef FORMAL
  // Read returns the last word written, one cycle later
  a_read : assert property (@(posedge clk) !rst_n || !due_q || (rdata == data_q));

  // Read data holds until the next read
  a_hold : assert property (@(posedge clk) !rst_n || !read_seen_q || read_q || (rdata == rdata_q));
`else
  int unsigned checks = 0;

  // Count the reads checked
  always @(posedge clk) begin
    if (rst_n && due_q) checks <= checks + 1;
  end

  a_read : assert property (@(posedge clk) disable iff (!rst_n) hit && !we && written_q |=> rdata == data_q);

  a_hold : assert property (@(posedge clk) disable iff (!rst_n) read_seen_q && !read_q |-> $stable(rdata));
`endif

endmodule
