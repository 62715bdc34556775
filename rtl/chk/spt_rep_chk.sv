// Replica unit checker

module spt_rep_chk
  import spt_pkg::*;
#(
    parameter int unsigned LOOKAHEAD   = 8,
    parameter int unsigned LOOKAHEAD_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    load,
    input logic                    kill,
    input logic                    primed,
    input logic                    done,
    input logic                    smp_valid,
    input logic                    smp_ready,
    input logic [    OFFSET_W-1:0] smp_offset,
    input logic                    code_rd,
    input logic                    code_rd_valid,
    input logic                    idle,
    input logic                    running,
    input logic [ LOOKAHEAD_W-1:0] la_count,
    input logic                    switch_now,
    input logic                    code_carry,
    input logic                    sum_carry,
    input logic                    phase_carry,
    input logic                    phase_sum_carry,
    input logic                    rate_negative,
    input logic                    cycle_up,
    input logic                    cycle_down,
    input logic [            15:0] cycles_low,
    input logic                    low_max,
    input logic                    low_min,
    input logic                    step,
    input logic                    step_carry,
    input logic [            31:0] step_frac,
    input logic [            31:0] code_frac,
    input logic [ CODE_CHIP_W-1:0] code_len_old,
    input logic [ CODE_CHIP_W-1:0] code_len_new,
    input logic [   SEC_LEN_W-1:0] sec_len_old,
    input logic [   SEC_LEN_W-1:0] sec_len_new,
    input logic [      SLOT_W-1:0] load_slot,
    input logic [CORR_COUNT_W-1:0] load_count,
    input logic                    epoch_wrap,
    input logic [             7:0] epoch_count,
    input logic [             7:0] integ_epochs
);

  localparam int unsigned WINDOW_NEXT = 4;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);

  logic                           fire;
  logic [           OFFSET_W-1:0] next_offset;

  // epoch boundaries passed since the handover
  logic [CHANNELS_PER_ENGINE-1:0] slot_passed;
  logic [             SLOT_W-1:0] slot_q;
  logic                           passed_q;
  logic                           passed_before;

  assign fire = smp_valid && smp_ready;

  // follow the sample offsets of the slot
  always_ff @(posedge clk) begin
    if (!rst_n || load) next_offset <= '0;
    else if (fire) next_offset <= next_offset + 1'b1;
  end

  // Follow, slot by slot, whether the session has passed an epoch boundary. A START loads a
  // context whose correlated-sample count is 0, and a killed slot is never written back.
  assign passed_before = (done && (slot_q == load_slot)) ? passed_q : slot_passed[load_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_passed <= '0;
      slot_q      <= '0;
      passed_q    <= 1'b0;
    end else begin
      if (done) slot_passed[slot_q] <= passed_q;
      if (load) begin
        slot_q   <= load_slot;
        passed_q <= (load_count != '0) && passed_before;
      end else if (fire && code_carry && epoch_wrap) begin
        passed_q <= 1'b1;
      end
    end
  end

  // check the slot protocol
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> idle || done || kill);
  a_primed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> ##[1:16] (primed || kill));
  a_primed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) primed |=> !primed);
  // A parity kill can meet the last sample, and then ends the slot in that cycle
  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && (smp_offset == LAST_OFFSET) && !kill |-> ##[1:8] (done || kill));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_sample_order :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> smp_offset == next_offset);
  a_sample_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> primed || running);

  // check that samples never wait once primed
  a_ready_steady :
  assert property (@(posedge clk) disable iff (!rst_n) (primed || running) |-> smp_ready);
  a_window_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> la_count >= LOOKAHEAD_W'(WINDOW_NEXT));
  a_lookahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) la_count <= LOOKAHEAD_W'(LOOKAHEAD));

  // check that code reads come back two cycles later and only inside a slot
  a_code_latency :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd |-> ##2 code_rd_valid);
  a_code_response :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd_valid |-> $past(code_rd, 2));
  a_code_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) code_rd |-> !idle);

  // check that the registered carries match the sums whenever a sample fires
  a_code_carry :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> code_carry == sum_carry);
  a_phase_carry :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> phase_carry == phase_sum_carry);
  a_cycle_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> (low_max == (&cycles_low)) && (low_min == (cycles_low == '0)));
  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> (cycle_up == (phase_sum_carry && !rate_negative))
          && (cycle_down == (!phase_sum_carry && rate_negative)));

  // check that the carry of the code step, taken at load, holds in the step cycle
  a_step_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> step_carry == 1'((({1'b0, code_frac} + {1'b0, step_frac}) >> 32)));

  // check that a generation switch keeps the lengths the feed walks
  a_switch_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
    switch_now |-> (code_len_new == code_len_old) && (sec_len_new == sec_len_old));

  // check that ecount stays below the integration length from the first epoch boundary on
  a_count_below_integ :
  assert property (@(posedge clk) disable iff (!rst_n) passed_q |-> epoch_count < integ_epochs);

endmodule
