// Acquisition testbench pins

interface spt_acq_tb_if (
  input logic clk
);

  logic        rst_n;

  // sample input
  logic        sample_valid;
  logic [3:0]  sample_i;
  logic [3:0]  sample_q;

  // AXI4-Lite
  logic        awvalid;
  logic        awready;
  logic [17:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [17:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;

  // AXI4-Stream
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;

  logic        irq;

endinterface
