// FFT checker

module spt_acq_fft_chk
  import spt_acq_pkg::*;
#(
    parameter int unsigned LOG_L_MAX = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LOG_N_W-1:0] log_l,
    input logic               in_valid,
    input logic               in_first,
    input logic               in_last,
    input logic               out_valid,
    input logic               out_first,
    input logic               out_last
);

  localparam int unsigned COUNT_W = LOG_L_MAX + 1;

  logic [COUNT_W-1:0] frame_end;
  logic in_open_q;
  logic [COUNT_W-1:0] in_beats_q;
  logic out_open_q;
  logic [COUNT_W-1:0] out_beats_q;
  logic [2:0] inside_q;
  logic [1:0] held_q;

  assign frame_end = (COUNT_W'(1) << log_l) - 1'b1;

  // Follow the reset one cycle late
  // The disable condition of a concurrent assertion is read after the clock
  // edge's updates, so a reset that ends at the edge where the unit samples it
  // would not disable that edge's checks without this copy.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  // Count the beats of the open input and output frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open_q   <= 1'b0;
      in_beats_q  <= '0;
      out_open_q  <= 1'b0;
      out_beats_q <= '0;
      inside_q    <= '0;
      held_q      <= '0;
    end else begin
      if (in_valid) begin
        in_open_q  <= !in_last;
        in_beats_q <= in_first ? COUNT_W'(1) : in_beats_q + 1'b1;
      end
      if (out_valid) begin
        out_open_q  <= !out_last;
        out_beats_q <= out_first ? COUNT_W'(1) : out_beats_q + 1'b1;
      end
      inside_q <= inside_q + 3'(in_valid && in_first) - 3'(out_valid && out_last);
      held_q   <= held_q + 2'(in_valid && in_last) - 2'(out_valid && out_last);
    end
  end

  // Check the input frames
  a_in_length :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    in_valid && in_first |-> log_l >= LOG_N_W'(LOG_N_MIN) && log_l <= LOG_N_W'(LOG_L_MAX));
  a_in_starts_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) in_valid && !in_open_q |-> in_first);
  a_in_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) in_valid && in_open_q |-> !in_first);
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) in_open_q |-> in_valid);
  a_in_last_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    in_valid |-> in_last == ((in_first ? '0 : in_beats_q) == frame_end));

  // Check that the length holds while a frame is inside
  a_length_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) inside_q != '0 |-> $stable(
      log_l
  ));
  // Check that the frame information has a place, two frames between last beats at most
  a_two_frames_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) held_q != 2'd3);

  // Check the output frames
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid);
  a_out_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(out_valid));
  a_out_starts_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) out_valid && !out_open_q |-> out_first);
  a_out_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) out_valid && out_open_q |-> !out_first);
  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) out_open_q |-> out_valid);
  a_out_last_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q)
    out_valid |-> out_last == ((out_first ? '0 : out_beats_q) == frame_end));
  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_q) out_valid && out_first |-> inside_q != '0);

endmodule
