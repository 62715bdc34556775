// Multiplier checker

module spt_acq_mul_chk
  import spt_acq_pkg::*;
#(
    parameter int unsigned LATENCY = 7
) (
    input logic        clk,
    input logic        rst_n,
    input logic        running,
    input logic        in_valid,
    input logic        in_first,
    input logic        in_last,
    input frame_meta_t in_meta,
    input logic        out_valid,
    input logic        out_first,
    input logic        out_last,
    input frame_meta_t out_meta,
    input logic        code_sat_valid
);

  logic code_stored;
  logic running_q;
  logic [3:0] settle;
  frame_meta_t in_fixed;
  frame_meta_t out_fixed;

  // Note the code frame of the running job
  always_ff @(posedge clk) begin
    running_q <= rst_n && running;
    if (!rst_n || (running && !running_q)) begin
      code_stored <= 1'b0;
    end else if (in_valid && in_last && in_meta.kind == FRAME_CODE) begin
      code_stored <= 1'b1;
    end
  end

  // Wait out the pipeline after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (settle != 4'(LATENCY)) begin
      settle <= settle + 1'b1;
    end
  end

  // Leave out the counts, which are complete only on the last beat
  always_comb begin
    in_fixed          = in_meta;
    in_fixed.sat_fwd  = '0;
    in_fixed.sat_mul  = '0;
    out_fixed         = out_meta;
    out_fixed.sat_fwd = '0;
    out_fixed.sat_mul = '0;
  end

  // Check the input frames
  a_in_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !$past(
      in_valid && !in_last
  ) |-> in_first);
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_last |=> in_valid && !in_first);
  a_in_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> $stable(in_fixed));
  a_code_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first && in_meta.kind == FRAME_DATA |-> code_stored);

  // Check that data frames come out whole after the fixed latency
  a_out_follows :
  assert property (@(posedge clk) disable iff (!rst_n) settle == 4'(LATENCY) |-> out_valid == $past(
      in_valid && in_meta.kind == FRAME_DATA, LATENCY
  ));
  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && settle == 4'(LATENCY) |-> out_first == $past(
      in_first, LATENCY
  ) && out_last == $past(
      in_last, LATENCY
  ));
  a_out_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_first |-> $stable(
      out_fixed
  ));

  // Check that a code frame reports its saturations once, at its end
  a_code_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle == 4'(LATENCY) |-> code_sat_valid == $past(
      in_valid && in_last && in_meta.kind == FRAME_CODE, 2
  ));

endmodule
