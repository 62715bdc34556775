// Dump FIFO property test

module tb_cor_fifo_props;
  import spt_pkg::*;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MIN_CHECKS = 1000;

  logic      clk = 1'b0;
  logic      rst_n;
  logic      push_first;
  dump_rec_t first_rec;
  logic      push_second;
  dump_rec_t second_rec;
  logic      pop;
  logic      head_valid;
  dump_rec_t head_rec;
  logic      room;
  logic      pick_first;
  logic      pick_second;

  always #1 clk = ~clk;

  spt_cor_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (push_first),
      .first_rec  (first_rec),
      .push_second(push_second),
      .second_rec (second_rec),
      .pop        (pop),
      .head_valid (head_valid),
      .head_rec   (head_rec),
      .room       (room)
  );

  spt_cor_fifo_props #(
      .DEPTH(DEPTH)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (push_first),
      .first_rec  (first_rec),
      .push_second(push_second),
      .second_rec (second_rec),
      .pop        (pop),
      .head_valid (head_valid),
      .head_rec   (head_rec),
      .room       (room),
      .pick_first (pick_first),
      .pick_second(pick_second)
  );

  function automatic dump_rec_t random_rec();
    dump_rec_t rec;
    for (int i = 0; i < $bits(dump_rec_t); i++) begin
      rec[i] = 1'($urandom_range(0, 1));
    end
    return rec;
  endfunction

  // Drive pushes with room, random pops and resets
  initial begin
    rst_n       = 1'b0;
    push_first  = 1'b0;
    push_second = 1'b0;
    pop         = 1'b0;
    pick_first  = 1'b0;
    pick_second = 1'b0;
    first_rec   = '0;
    second_rec  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 5000 == 4999) begin
        $display("cycle %0d: reset, %0d records checked", cycle, u_props.checks);
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      push_first  = room && ($urandom_range(0, 99) < 45);
      push_second = $urandom_range(0, 99) < 30;
      pop         = $urandom_range(0, 99) < 55;
      pick_first  = $urandom_range(0, 1) == 0;
      pick_second = $urandom_range(0, 1) == 0;
      first_rec   = random_rec();
      second_rec  = random_rec();
    end

    $display("%0d records checked", u_props.checks);
    if (u_props.checks >= MIN_CHECKS) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: fewer than %0d records checked", MIN_CHECKS);
    end
    $finish;
  end

endmodule
