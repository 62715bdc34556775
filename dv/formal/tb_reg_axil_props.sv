// AXI4-Lite front end property test

module tb_reg_axil_props;
  import spt_reg_pkg::*;

  localparam int unsigned DONE_LIMIT = 4;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MIN_RESPONSES = 1000;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wvalid;
  logic                  wready;
  logic                  bvalid;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic                  rvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  req_valid;
  logic                  req_write;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [AXI_DATA_W-1:0] req_wdata;
  logic [AXI_STRB_W-1:0] req_wstrb;
  logic                  req_done;
  axi_resp_e             req_resp;
  logic [AXI_DATA_W-1:0] req_rdata;
  int unsigned           latency;
  int unsigned           waited;
  int unsigned           writes = 0;
  int unsigned           reads = 0;

  always #1 clk = ~clk;

  spt_reg_axil u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .req_wstrb     (req_wstrb),
      .req_done      (req_done),
      .req_resp      (req_resp),
      .req_rdata     (req_rdata)
  );

  spt_reg_axil_props #(
      .DONE_LIMIT(DONE_LIMIT)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (1'b1),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (1'b1),
      .req_valid     (req_valid),
      .req_done      (req_done)
  );

  // Count responses
  always @(posedge clk) begin
    if (rst_n && bvalid) writes <= writes + 1;
    if (rst_n && rvalid) reads <= reads + 1;
  end

  // Answer each access after 0 to DONE_LIMIT-1 cycles
  always @(negedge clk) begin
    req_done  = 1'b0;
    req_resp  = axi_resp_e'($urandom_range(0, 1) ? RESP_OKAY : RESP_SLVERR);
    req_rdata = $urandom;
    if (!rst_n || !req_valid) begin
      waited  = 0;
      latency = $urandom_range(0, DONE_LIMIT - 1);
    end else if (waited == latency) begin
      req_done = 1'b1;
      waited   = 0;
      latency  = $urandom_range(0, DONE_LIMIT - 1);
    end else begin
      waited++;
    end
  end

  // Raise each channel at random and hold it until taken
  initial begin
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ((cycle % 5000) == 4999) begin
        rst_n   = 1'b0;
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
        continue;
      end
      rst_n = 1'b1;
      if ((awvalid && awready) || (!awvalid && $urandom_range(0, 2) == 0)) begin
        awvalid = $urandom_range(0, 1);
        awaddr  = AXI_ADDR_W'($urandom);
      end
      if ((wvalid && wready) || (!wvalid && $urandom_range(0, 2) == 0)) begin
        wvalid = $urandom_range(0, 1);
        wdata  = $urandom;
        wstrb  = AXI_STRB_W'($urandom);
      end
      if ((arvalid && arready) || (!arvalid && $urandom_range(0, 2) == 0)) begin
        arvalid = $urandom_range(0, 1);
        araddr  = AXI_ADDR_W'($urandom);
      end
    end

    $display("%0d write and %0d read responses", writes, reads);
    if (writes >= MIN_RESPONSES && reads >= MIN_RESPONSES) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: fewer than %0d responses of a kind", MIN_RESPONSES);
    end
    $finish;
  end

endmodule
