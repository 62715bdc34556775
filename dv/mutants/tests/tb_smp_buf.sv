// Sample buffer ports against an array

module tb_smp_buf;
  import spt_pkg::*;

  localparam int unsigned CYCLES = 6000;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  rd_req;
  logic [BUF_ADDR_W-1:0] rd_addr;
  logic                  rd_grant;
  logic                  rd_valid;
  logic [BUF_WORD_W-1:0] rd_data;

  logic [BUF_WORD_W-1:0] model     [BUF_DEPTH];
  bit                    written   [BUF_DEPTH];
  logic                  expect_valid;
  logic [BUF_ADDR_W-1:0] expect_addr;
  int                    errors = 0;
  int                    reads = 0;
  int                    resets = 0;
  bit                    armed = 1'b0;

  always #1 clk = ~clk;

  spt_block_if block (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_smp_buf u_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .block   (block),
      .rd_req  (rd_req),
      .rd_addr (rd_addr),
      .rd_grant(rd_grant),
      .rd_valid(rd_valid),
      .rd_data (rd_data)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s at %0t", what, $time);
  endfunction

  // Check the outputs of the last edge, then follow the read and write of this one
  always @(posedge clk) begin
    if (armed) check();
    armed <= armed || !rst_n;
    expect_valid <= rst_n && rd_req && !block.wr_en;
    expect_addr  <= rd_addr;
    if (block.wr_en) begin
      model[block.wr_addr]   <= block.wr_data;
      written[block.wr_addr] <= 1'b1;
    end
  end

  function automatic void check();
    if (rd_grant !== (rd_req && !block.wr_en)) fail($sformatf("rd_grant %b", rd_grant));
    if (rd_valid !== expect_valid) fail($sformatf("rd_valid %b, want %b", rd_valid, expect_valid));
    if (expect_valid && written[expect_addr]) begin
      reads++;
      if (rd_data !== model[expect_addr]) fail($sformatf("word %0d read %h, want %h", expect_addr, rd_data, model[expect_addr]));
    end
  endfunction

  task automatic drive();
    @(negedge clk);
    block.wr_en   = $urandom_range(3) == 0;
    block.wr_addr = $urandom_range(BUF_DEPTH - 1);
    block.wr_data = $urandom;
    rd_req        = $urandom_range(1);
    rd_addr       = $urandom_range(BUF_DEPTH - 1);
  endtask

  initial begin
    rst_n = 1'b0;
    expect_valid = 1'b0;
    block.wr_en = 1'b0;
    block.wr_addr = '0;
    block.wr_data = '0;
    rd_req = 1'b0;
    rd_addr = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Traffic with resets now and then, reads running into each reset
    repeat (CYCLES) begin
      drive();
      if ($urandom_range(499) == 0) begin
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3, 1)) drive();
        rst_n = 1'b1;
      end
    end

    $display("tb_smp_buf: %0d reads compared, %0d resets", reads, resets);
    if (reads < CYCLES / 8) fail("too few reads compared");
    if (resets == 0) fail("no reset during traffic");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
