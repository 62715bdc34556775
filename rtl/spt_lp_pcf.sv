// PCF combinations and monitor terms from the CORDIC magnitudes

module spt_lp_pcf
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter bit VEVL_ENABLE = 1,
    parameter int unsigned TAG_W = 3
) (
    input logic clk,
    input logic rst_n,

    // CORDIC results in pass order, with the record's kappa and mode
    input logic                      cordic_valid,
    input logic        [  TAG_W-1:0] cordic_tag,
    input logic        [ PASS_W-1:0] cordic_pass,
    input logic        [  MAG_W-1:0] cordic_mag,
    input logic signed [ANGLE_W-1:0] cordic_angle,
    input logic        [        7:0] cordic_kappa,
    input logic                      cordic_boc,

    // Results of one dump
    output logic                      out_valid,
    output logic        [  TAG_W-1:0] out_tag,
    output logic        [  MAG_W-1:0] out_prompt,
    output logic signed [ANGLE_W-1:0] out_theta,
    output logic        [  MAG_W-1:0] out_early,
    output logic        [  MAG_W-1:0] out_late,
    output logic        [  MAG_W-1:0] out_energy_early,
    output logic        [  MAG_W-1:0] out_energy_late,
    output logic        [  MAG_W-1:0] out_side_early,
    output logic        [  MAG_W-1:0] out_side_late
);

  localparam logic [PASS_W-1:0] LAST_PASS = VEVL_ENABLE ? PASS_VL : PASS_BL;
  localparam int unsigned DONE_DELAY = 3;
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned PART_W = HALF_W + 8;
  localparam int unsigned SUM_W = MAG_W + 1;

  typedef logic signed [PCF_W-1:0] diff_t;

  function automatic logic [MAG_W-1:0] clamp_low(input diff_t value);
    return (value < 0) ? '0 : MAG_W'(value);
  endfunction

  logic                       in_valid;
  logic        [   TAG_W-1:0] in_tag;
  logic        [  PASS_W-1:0] in_pass;
  logic        [   MAG_W-1:0] in_mag;
  logic signed [ ANGLE_W-1:0] in_angle;
  logic        [         7:0] in_kappa;
  logic                       in_boc;
  logic                       boc_q;
  logic        [         7:0] kappa_q;
  logic        [   TAG_W-1:0] tag_q;
  logic        [   MAG_W-1:0] prompt_q;
  logic signed [ ANGLE_W-1:0] theta_q;
  logic        [   MAG_W-1:0] early_q;
  logic        [   MAG_W-1:0] late_q;
  logic        [   MAG_W-1:0] pair_first_q;
  logic        [   SUM_W-1:0] pair_sum_q;
  diff_t                      energy_raw_q;
  logic                       energy_early_q;
  logic                       energy_valid_q;
  logic        [   MAG_W-1:0] energy_early;
  logic        [   MAG_W-1:0] energy_late;

  // (256 + k) |c| >> 8 as |c| + (k |c| >> 8)
  logic                       term_valid_q     [1:3];
  logic                       term_early_q     [1:3];
  logic        [   MAG_W-1:0] center_q         [1:2];
  logic        [  PART_W-1:0] center_low_1;
  logic        [  PART_W-1:0] center_high_1;
  logic        [ MAG_W+8-1:0] center_scaled_2;
  logic        [   SUM_W-1:0] term_3;
  logic        [   SUM_W-1:0] term_early_q_val;
  logic        [   SUM_W-1:0] term_late_q_val;

  // |a| + |b| - term
  logic        [   MAG_W-1:0] mix_first_q;
  logic        [   SUM_W-1:0] mix_term_q;
  logic        [   SUM_W-1:0] mix_sum_q;
  logic                       mix_early_q;
  logic                       mix_valid_q;
  diff_t                      combo_raw_q;
  logic                       combo_early_q;
  logic                       combo_valid_q;

  logic        [   MAG_W-1:0] side_early_q;
  logic        [   MAG_W-1:0] side_late_q;
  logic        [DONE_DELAY:1] done_q;

  // Register the CORDIC results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cordic_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_tag   <= cordic_tag;
    in_pass  <= cordic_pass;
    in_mag   <= cordic_mag;
    in_angle <= cordic_angle;
    in_kappa <= cordic_kappa;
    in_boc   <= cordic_boc;
  end

  // Keep the prompt, the first magnitude of each pair and the pair sums
  always_ff @(posedge clk) begin
    if (in_valid) begin
      case (in_pass)
        PASS_P: begin
          prompt_q <= in_mag;
          theta_q  <= in_angle;
          kappa_q  <= in_kappa;
          boc_q    <= in_boc;
          tag_q    <= in_tag;
        end
        PASS_AE, PASS_AL: mix_first_q <= in_mag;
        PASS_BE: mix_term_q <= term_early_q_val;
        PASS_BL: mix_term_q <= term_late_q_val;
        PASS_VE: side_early_q <= in_mag;
        default: ;
      endcase
    end
  end

  // q = max(0, |z1| + |z2| - 2 |c|)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_valid_q <= 1'b0;
    end else begin
      energy_valid_q <= in_valid && ((in_pass == PASS_CE) || (in_pass == PASS_CL));
    end
  end

  // Passes of a dump come on consecutive cycles, so the sum of the two magnitudes before a
  // c pass is |z1| + |z2|; the sum runs freely to keep the pass decode off the adder.
  always_ff @(posedge clk) begin
    pair_first_q   <= in_mag;
    pair_sum_q     <= SUM_W'(pair_first_q) + SUM_W'(in_mag);
    energy_raw_q   <= diff_t'(pair_sum_q) - (diff_t'(in_mag) <<< 1);
    energy_early_q <= in_pass == PASS_CE;
    if (energy_valid_q && energy_early_q) begin
      energy_early <= clamp_low(energy_raw_q);
    end
    if (energy_valid_q && !energy_early_q) begin
      energy_late <= clamp_low(energy_raw_q);
    end
  end

  // Scale |c| by kappa in two 8 x 15 parts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= 3; s++) begin
        term_valid_q[s] <= 1'b0;
      end
    end else begin
      term_valid_q[1] <= in_valid && ((in_pass == PASS_CE) || (in_pass == PASS_CL));
      for (int s = 2; s <= 3; s++) begin
        term_valid_q[s] <= term_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    term_early_q[1] <= in_pass == PASS_CE;
    center_q[1]     <= in_mag;
    center_low_1    <= PART_W'(kappa_q) * PART_W'(in_mag[HALF_W-1:0]);
    center_high_1   <= PART_W'(kappa_q) * PART_W'(in_mag[MAG_W-1:HALF_W]);
    for (int s = 2; s <= 3; s++) begin
      term_early_q[s] <= term_early_q[s-1];
    end
    center_q[2] <= center_q[1];
    center_scaled_2 <= {
      PART_W'(center_high_1) + PART_W'(center_low_1[PART_W-1:HALF_W]), center_low_1[HALF_W-1:0]
    };
    term_3 <= SUM_W'(center_q[2]) + SUM_W'(center_scaled_2 >> 8);
    if (term_valid_q[3] && term_early_q[3]) begin
      term_early_q_val <= term_3;
    end
    if (term_valid_q[3] && !term_early_q[3]) begin
      term_late_q_val <= term_3;
    end
  end

  // R = max(0, |a| + |b| - term)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mix_valid_q   <= 1'b0;
      combo_valid_q <= 1'b0;
    end else begin
      mix_valid_q   <= in_valid && ((in_pass == PASS_BE) || (in_pass == PASS_BL));
      combo_valid_q <= mix_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    mix_sum_q     <= SUM_W'(mix_first_q) + SUM_W'(in_mag);
    mix_early_q   <= in_pass == PASS_BE;
    combo_raw_q   <= diff_t'(mix_sum_q) - diff_t'(mix_term_q);
    combo_early_q <= mix_early_q;
  end

  // Early and late of the discriminator, E1 and L1 or the PCF combinations. The mode selects
  // the write rather than the output, so that its fan-out stays off the divider's adders.
  always_ff @(posedge clk) begin
    if (in_valid && (in_pass == PASS_E1) && !boc_q) begin
      early_q <= in_mag;
    end else if (combo_valid_q && combo_early_q && boc_q) begin
      early_q <= clamp_low(combo_raw_q);
    end
    if (in_valid && (in_pass == PASS_L1) && !boc_q) begin
      late_q <= in_mag;
    end else if (combo_valid_q && !combo_early_q && boc_q) begin
      late_q <= clamp_low(combo_raw_q);
    end
  end

  // VL comes last, so it is taken outside the pass case like the results
  always_ff @(posedge clk) begin
    if (in_valid && (in_pass == PASS_VL)) begin
      side_late_q <= in_mag;
    end
  end

  // Give the results a few cycles after the last pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[DONE_DELAY-1:1], in_valid && (in_pass == LAST_PASS)};
    end
  end

  assign out_valid        = done_q[DONE_DELAY];
  assign out_tag          = tag_q;
  assign out_prompt       = prompt_q;
  assign out_theta        = theta_q;
  assign out_early        = early_q;
  assign out_late         = late_q;
  assign out_energy_early = energy_early;
  assign out_energy_late  = energy_late;
  assign out_side_early   = VEVL_ENABLE ? side_early_q : '0;
  assign out_side_late    = VEVL_ENABLE ? side_late_q : '0;

endmodule
