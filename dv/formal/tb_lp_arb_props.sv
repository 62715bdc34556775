// Loop-processor arbiter property test

module tb_lp_arb_props;
  import spt_pkg::*;

  localparam int unsigned NUM_ENGINES = 3;
  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MIN_GRANTS = 1000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [NUM_ENGINES-1:0] request;
  logic                   enable;
  logic                   grant_valid;
  logic [   ENGINE_W-1:0] grant_engine;
  int unsigned            grants = 0;
  int unsigned            longest = 0;

  always #1 clk = ~clk;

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

  // Follow every engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_props
    spt_lp_arb_props #(
        .NUM_ENGINES(NUM_ENGINES)
    ) u_props (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (request),
        .enable      (enable),
        .grant_valid (grant_valid),
        .grant_engine(grant_engine),
        .watch       (ENGINE_W'(e))
    );
  end

  // Count grants and the longest wait seen
  always @(posedge clk) begin
    if (rst_n && grant_valid) grants <= grants + 1;
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_wait
    always @(posedge clk) begin
      if (g_props[e].u_props.others_q > longest) longest <= g_props[e].u_props.others_q;
    end
  end

  // Hold requests until granted, as the loop processor does, with random drops
  initial begin
    rst_n   = 1'b0;
    request = '0;
    enable  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % 5000) != 4999;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (grant_valid && grant_engine == ENGINE_W'(e)) begin
          request[e] = $urandom_range(0, 3) == 0;
        end else if (!request[e]) begin
          request[e] = $urandom_range(0, 1) == 0;
        end else if ($urandom_range(0, 99) == 0) begin
          request[e] = 1'b0;
        end
      end
      enable = !grant_valid && ($urandom_range(0, 99) < 80);
    end

    $display("%0d grants, longest wait %0d grants to others", grants, longest);
    if (grants >= MIN_GRANTS && longest == NUM_ENGINES - 1) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: want %0d grants and a wait of %0d", MIN_GRANTS, NUM_ENGINES - 1);
    end
    $finish;
  end

endmodule
