// Dump FIFO against a queue

module tb_cor_fifo;
  import spt_pkg::*;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned REC_W = $bits(dump_rec_t);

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

  dump_rec_t model[$];
  int        errors = 0;
  int        popped = 0;
  int        fill_seen[DEPTH+1];
  int        stall_left = 0;

  always #1 clk = ~clk;

  spt_cor_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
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

  function automatic dump_rec_t random_rec();
    logic [REC_W-1:0] bits;
    for (int b = 0; b < REC_W; b += 32) bits[b+:32] = $urandom;
    return dump_rec_t'(bits);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s at %0t", what, $time);
  endfunction

  // Compare the outputs with the queue, then drive the next cycle
  task automatic step(bit check_room);
    @(negedge clk);
    fill_seen[model.size()]++;
    if (head_valid !== (model.size() != 0)) fail($sformatf("head_valid %b with %0d queued", head_valid, model.size()));
    if (model.size() != 0 && head_rec !== model[0]) fail("head record differs from the queue");
    if (check_room && room !== (model.size() <= DEPTH - 2)) fail($sformatf("room %b with %0d queued", room, model.size()));

    // Pop with long stalls so the FIFO fills
    if (stall_left > 0) begin
      stall_left--;
      pop = 1'b0;
    end else if ($urandom_range(19) == 0) begin
      stall_left = $urandom_range(40, 1);
      pop = 1'b0;
    end else begin
      pop = $urandom_range(2) == 0;
    end
    push_first  = room && ($urandom_range(3) != 0);
    push_second = push_first && ($urandom_range(2) == 0);
    first_rec   = random_rec();
    second_rec  = random_rec();
  endtask

  // Apply the cycle's pushes and pop to the queue after the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
        popped++;
      end
      if (push_first) model.push_back(first_rec);
      if (push_first && push_second) model.push_back(second_rec);
    end
  end

  initial begin
    rst_n = 1'b0;
    push_first = 1'b0;
    push_second = 1'b0;
    pop = 1'b0;
    first_rec = random_rec();
    second_rec = random_rec();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Traffic, a reset with records queued, then traffic again
    repeat (CYCLES / 2) step(1'b1);
    rst_n = 1'b0;
    push_first = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) step(1'b1);

    foreach (fill_seen[n]) $display("tb_cor_fifo: %0d cycles with %0d queued", fill_seen[n], n);
    if (fill_seen[DEPTH-1] == 0 || fill_seen[DEPTH] == 0) fail("the FIFO never held three and four records");
    if (popped < CYCLES / 20) fail($sformatf("only %0d records popped", popped));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
