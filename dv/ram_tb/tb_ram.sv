// RAM wrapper check

module tb_ram;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int finished = 0;
  int errors = 0;

  // One wrapper shape against a plain array
  `define SPT_RAM_CHECK(NAME, W, D) \
    logic NAME``_en; \
    logic NAME``_we; \
    logic [$clog2(D)-1:0] NAME``_addr; \
    logic [W-1:0] NAME``_wdata; \
    logic [W-1:0] NAME``_rdata; \
    logic [W-1:0] NAME``_ref[D]; \
    logic [W-1:0] NAME``_expect; \
    logic NAME``_check; \
    spt_ram_sp #(.WIDTH(W), .DEPTH(D)) u_``NAME ( \
      .clk(clk), .en(NAME``_en), .we(NAME``_we), .addr(NAME``_addr), \
      .wdata(NAME``_wdata), .rdata(NAME``_rdata)); \
    initial begin \
      NAME``_en = 1'b0; \
      NAME``_check = 1'b0; \
      for (int i = 0; i < D; i++) begin \
        @(negedge clk); \
        NAME``_en = 1'b1; \
        NAME``_we = 1'b1; \
        NAME``_addr = i; \
        NAME``_wdata = {10{$urandom()}}; \
        NAME``_ref[i] = NAME``_wdata; \
      end \
      repeat (4000) begin \
        @(negedge clk); \
        if (NAME``_check && NAME``_rdata !== NAME``_expect) begin \
          $display("mismatch %s addr %0d", `"NAME`", NAME``_addr); \
          errors++; \
        end \
        NAME``_check = 1'b0; \
        NAME``_en = 1'($urandom_range(0, 1)); \
        NAME``_we = 1'($urandom_range(0, 1)); \
        NAME``_addr = $urandom_range(0, D - 1); \
        NAME``_wdata = {10{$urandom()}}; \
        if (NAME``_en && NAME``_we) NAME``_ref[NAME``_addr] = NAME``_wdata; \
        if (NAME``_en && !NAME``_we) begin \
          NAME``_check = 1'b1; \
          NAME``_expect = NAME``_ref[NAME``_addr]; \
        end \
      end \
      $display("checked %s (%0d x %0d)", `"NAME`", D, W); \
      finished++; \
    end

  `SPT_RAM_CHECK(code, 33, 4096)
  `SPT_RAM_CHECK(fifo, 64, 512)
  `SPT_RAM_CHECK(buffer, 32, 256)
  `SPT_RAM_CHECK(context, 300, 32)
  `SPT_RAM_CHECK(small, 20, 64)
  `SPT_RAM_CHECK(state, 100, 128)
  `SPT_RAM_CHECK(wide, 34, 256)

  // Report once every shape is done
  initial begin
    wait (finished == 7);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
