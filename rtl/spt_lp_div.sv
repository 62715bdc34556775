// Code discriminator by shift-subtract division

module spt_lp_div
  import spt_pkg::*;
#(
    parameter int unsigned ID_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [ ID_W-1:0] in_id,
    input logic [MAG_W-1:0] in_early,
    input logic [MAG_W-1:0] in_late,

    output logic                   out_valid,
    output logic        [ID_W-1:0] out_id,
    output logic signed [    15:0] out_disc
);

  localparam int unsigned QUOT_W = 16;
  localparam int unsigned SUM_W = MAG_W + 1;
  localparam int unsigned REM_W = SUM_W + 1;
  localparam int unsigned STAGES = QUOT_W + 3;
  localparam logic [QUOT_W-1:0] QUOT_MAX = QUOT_W'(32767);

  logic                     valid_q      [  STAGES];
  logic        [  ID_W-1:0] id_q         [  STAGES];

  // Sum and difference
  logic signed [ SUM_W-1:0] diff_q;
  logic        [ SUM_W-1:0] sum_q;

  // Divider operands, one set a stage
  logic        [ REM_W-1:0] rem_q        [QUOT_W+1];
  logic        [ SUM_W-1:0] den_q        [QUOT_W+1];
  logic        [QUOT_W-1:0] quot_q       [QUOT_W+1];
  logic                     negative_q   [QUOT_W+1];
  logic                     zero_q       [QUOT_W+1];

  logic        [ REM_W-1:0] trial        [  QUOT_W];
  logic        [ REM_W-1:0] difference   [  QUOT_W];
  logic                     fits         [  QUOT_W];
  logic        [QUOT_W-1:0] quot_clamped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    id_q[0] <= in_id;
    for (int s = 1; s < STAGES; s++) begin
      id_q[s] <= id_q[s-1];
    end
  end

  // Form early minus late and early plus late
  always_ff @(posedge clk) begin
    diff_q <= $signed({1'b0, in_early}) - $signed({1'b0, in_late});
    sum_q  <= SUM_W'(in_early) + SUM_W'(in_late);
  end

  // Find one quotient bit a stage, most significant first
  always_comb begin
    for (int b = 0; b < QUOT_W; b++) begin
      trial[b] = (b == 0) ? rem_q[b] : (rem_q[b] << 1);
      difference[b] = trial[b] - REM_W'(den_q[b]);
      fits[b] = trial[b] >= REM_W'(den_q[b]);
    end
  end

  always_ff @(posedge clk) begin
    // Take the magnitude of the difference
    rem_q[0]      <= REM_W'(diff_q < 0 ? -diff_q : diff_q);
    den_q[0]      <= sum_q;
    quot_q[0]     <= '0;
    negative_q[0] <= diff_q < 0;
    zero_q[0]     <= sum_q == '0;

    for (int b = 0; b < QUOT_W; b++) begin
      rem_q[b+1]      <= fits[b] ? difference[b] : trial[b];
      den_q[b+1]      <= den_q[b];
      quot_q[b+1]     <= {quot_q[b][QUOT_W-2:0], fits[b]};
      negative_q[b+1] <= negative_q[b];
      zero_q[b+1]     <= zero_q[b];
    end
  end

  // Clamp, apply the sign, and give zero for a zero sum
  assign quot_clamped = (quot_q[QUOT_W] > QUOT_MAX) ? QUOT_MAX : quot_q[QUOT_W];

  always_ff @(posedge clk) begin
    if (zero_q[QUOT_W]) begin
      out_disc <= '0;
    end else if (negative_q[QUOT_W]) begin
      out_disc <= -$signed(quot_clamped);
    end else begin
      out_disc <= $signed(quot_clamped);
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_id    = id_q[STAGES-1];

endmodule
