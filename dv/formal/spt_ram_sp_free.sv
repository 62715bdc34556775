// Free-running stand-in for the RAM wrapper in proofs

module spt_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // Leave the read data undriven, so that the proof script makes it free in every cycle
  logic unused;

  assign unused = ^{clk, en, we, addr, wdata};

endmodule
