// PCF terms and their monitor test in the build without VE and VL

module spt_lp_pcf_side_view
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned TAG_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                      cordic_valid,
    input logic        [  TAG_W-1:0] cordic_tag,
    input logic        [ PASS_W-1:0] cordic_pass,
    input logic        [  MAG_W-1:0] cordic_mag,
    input logic signed [ANGLE_W-1:0] cordic_angle,
    input logic        [        7:0] cordic_kappa,
    input logic                      cordic_boc,

    output logic                      out_valid,
    output logic        [  TAG_W-1:0] out_tag,
    output logic        [  MAG_W-1:0] out_prompt,
    output logic signed [ANGLE_W-1:0] out_theta,
    output logic        [  MAG_W-1:0] out_early,
    output logic        [  MAG_W-1:0] out_late,
    output logic        [  MAG_W-1:0] out_energy_early,
    output logic        [  MAG_W-1:0] out_energy_late,

    input logic                     req_valid,
    input logic [    CHANNEL_W-1:0] req_channel,
    input logic                     req_first,
    input logic [        MAG_W-1:0] req_energy_early,
    input logic [        MAG_W-1:0] req_energy_late,
    input logic [NOISE_FLOOR_W-1:0] req_floor,
    input logic [              3:0] req_avg_shift,
    input logic [              7:0] req_lock_on,
    input logic [              7:0] req_lock_off,
    input logic [              7:0] req_settle,
    input logic [              7:0] req_energy_thr,
    input logic [              7:0] req_wd_thr,
    input logic [              7:0] req_wd_limit,
    input logic                     recovering_2,
    input logic                     returning_4,
    input logic [      2*MAG_W-1:0] power_avg_8,

    output logic [ENERGY_W-1:0] energy_5,
    output logic                energy_clean_13,
    output logic                energy_trip_13,
    output logic                side_clean_13,
    output logic                side_trip_13,
    output logic                settling_13
);

  logic [MAG_W-1:0] side_early;
  logic [MAG_W-1:0] side_late;
  logic [MAG_W-1:0] slot_side_early_q;
  logic [MAG_W-1:0] slot_side_late_q;
  logic [MAG_W-1:0] req_side_early_q;
  logic [MAG_W-1:0] req_side_late_q;

  spt_lp_pcf #(
      .VEVL_ENABLE(1'b0),
      .TAG_W      (TAG_W)
  ) u_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid    (cordic_valid),
      .cordic_tag      (cordic_tag),
      .cordic_pass     (cordic_pass),
      .cordic_mag      (cordic_mag),
      .cordic_angle    (cordic_angle),
      .cordic_kappa    (cordic_kappa),
      .cordic_boc      (cordic_boc),
      .out_valid       (out_valid),
      .out_tag         (out_tag),
      .out_prompt      (out_prompt),
      .out_theta       (out_theta),
      .out_early       (out_early),
      .out_late        (out_late),
      .out_energy_early(out_energy_early),
      .out_energy_late (out_energy_late),
      .out_side_early  (side_early),
      .out_side_late   (side_late)
  );

  // Stand in for the slot's front register and the request register of spt_lp, which only
  // carry the side terms to the monitor
  always_ff @(posedge clk) begin
    slot_side_early_q <= side_early;
    slot_side_late_q  <= side_late;
    req_side_early_q  <= slot_side_early_q;
    req_side_late_q   <= slot_side_late_q;
  end

  spt_mon_pcf #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VEVL_ENABLE (1'b0)
  ) u_mon_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_channel     (req_channel),
      .req_first       (req_first),
      .req_energy_early(req_energy_early),
      .req_energy_late (req_energy_late),
      .req_side_early  (req_side_early_q),
      .req_side_late   (req_side_late_q),
      .req_floor       (req_floor),
      .req_avg_shift   (req_avg_shift),
      .req_lock_on     (req_lock_on),
      .req_lock_off    (req_lock_off),
      .req_settle      (req_settle),
      .req_energy_thr  (req_energy_thr),
      .req_wd_thr      (req_wd_thr),
      .req_wd_limit    (req_wd_limit),
      .recovering_2    (recovering_2),
      .returning_4     (returning_4),
      .power_avg_8     (power_avg_8),
      .energy_5        (energy_5),
      .energy_clean_13 (energy_clean_13),
      .energy_trip_13  (energy_trip_13),
      .side_clean_13   (side_clean_13),
      .side_trip_13    (side_trip_13),
      .settling_13     (settling_13)
  );

endmodule
