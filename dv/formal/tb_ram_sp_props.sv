// RAM wrapper property test

module tb_ram_sp_shape #(
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned WATCHED = 16,
    parameter int unsigned CYCLES  = 20000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned checks
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ADDR_W-1:0] watch     [WATCHED];
  int unsigned       watch_checks[WATCHED];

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

  for (genvar k = 0; k < WATCHED; k++) begin : g_props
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
        .watch_addr(watch[k])
    );

    assign watch_checks[k] = u_props.checks;
  end

  // Pick the followed addresses, all of them where they fit
  initial begin
    for (int k = 0; k < WATCHED; k++) begin
      watch[k] = (WATCHED == DEPTH) ? ADDR_W'(k) : ADDR_W'($urandom_range(0, DEPTH - 1));
    end
  end

  // Drive random accesses, mostly to followed addresses
  initial begin
    done  = 1'b0;
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    @(posedge rst_n);
    repeat (CYCLES) begin
      @(negedge clk);
      en   = $urandom_range(0, 99) < 70;
      we   = $urandom_range(0, 1) == 0;
      addr = ($urandom_range(0, 3) != 0) ? watch[$urandom_range(0, WATCHED - 1)]
                                         : ADDR_W'($urandom_range(0, DEPTH - 1));
      for (int i = 0; i < WIDTH; i++) begin
        wdata[i] = 1'($urandom_range(0, 1));
      end
    end
    @(negedge clk);
    en = 1'b0;
    checks = 0;
    for (int k = 0; k < WATCHED; k++) begin
      checks += watch_checks[k];
    end
    $display("%0d x %0d: %0d reads checked", DEPTH, WIDTH, checks);
    done = 1'b1;
  end

endmodule

module tb_ram_sp_props;

  localparam int unsigned MIN_CHECKS = 1000;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        flops_done;
  logic        macro_done;
  int unsigned flops_checks;
  int unsigned macro_checks;

  always #1 clk = ~clk;

  // Flop array, every address followed
  tb_ram_sp_shape #(
      .WIDTH  (16),
      .DEPTH  (16),
      .WATCHED(16)
  ) u_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (flops_done),
      .checks(flops_checks)
  );

  // Two rows of 256x64 macros, eight addresses followed
  tb_ram_sp_shape #(
      .WIDTH  (64),
      .DEPTH  (512),
      .WATCHED(8)
  ) u_macro (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (macro_done),
      .checks(macro_checks)
  );

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (flops_done && macro_done);
    if (flops_checks >= MIN_CHECKS && macro_checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: fewer than %0d reads checked on a shape", MIN_CHECKS);
    end
    $finish;
  end

endmodule
