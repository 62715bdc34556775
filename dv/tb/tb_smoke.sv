// Smoke test: checks a few spt_pkg facts against values typed here, so that
// the test runner has one real test from the start.

module tb_smoke;
  import spt_pkg::*;

  int errors = 0;

  task automatic check(input string what, input longint got, input longint want);
    if (got != want) begin
      $display("MISMATCH %s: got %0d, want %0d", what, got, want);
      errors++;
    end
  endtask

  initial begin
    // Serial-number compare of block tags, also across the 32-bit wrap
    check("block_before(FFFFFFF0, 10)", block_before(32'hFFFF_FFF0, 32'h0000_0010), 1);
    check("block_before(10, FFFFFFF0)", block_before(32'h0000_0010, 32'hFFFF_FFF0), 0);
    check("block_before(5, 6)", block_before(32'd5, 32'd6), 1);
    check("block_before(6, 5)", block_before(32'd6, 32'd5), 0);
    check("block_before(7, 7)", block_before(32'd7, 32'd7), 0);

    // Carrier table: half-turn antisymmetry, mid-rise end values
    for (int k = 0; k < 8; k++) begin
      check($sformatf("COS[%0d] == -COS[%0d]", k, k + 8), CARRIER_COS[k], -CARRIER_COS[k + 8]);
      check($sformatf("SIN[%0d] == -SIN[%0d]", k, k + 8), CARRIER_SIN[k], -CARRIER_SIN[k + 8]);
    end
    check("COS[0]", CARRIER_COS[0], 7);
    check("SIN[0]", CARRIER_SIN[0], 1);
    check("COS[7]", CARRIER_COS[7], -7);

    // Very-early/late offsets are floor(2^32 / M)
    check("ve_offset(BPSK)", ve_offset(1'b0, 4'd6), 64'h8000_0000);
    check("ve_offset(M=6)", ve_offset(1'b1, 4'd6), 715827882);
    check("ve_offset(M=10)", ve_offset(1'b1, 4'd10), 429496729);
    check("ve_offset(M=12)", ve_offset(1'b1, 4'd12), 357913941);

    // Derived widths
    check("SAMPLE_TAG_W", SAMPLE_TAG_W, 41);
    check("CODE_ADDR_W", CODE_ADDR_W, 12);

    if (errors != 0) $fatal(1, "TEST FAILED: %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
