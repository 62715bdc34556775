// Lock monitor cut to a black box for the loop processor's equivalence

module spt_mon
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned TAG_W = 2,
    parameter bit VEVL_ENABLE = 1
) (
    input logic          clk,
    input logic          rst_n,
          spt_mon_if.mon mon
);

  spt_lp_mon_box u_box (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (mon.req_valid),
      .req_marker      (mon.req_marker),
      .req_tag         (3'(mon.req_tag)),
      .req_channel     (mon.req_channel),
      .req_first       (mon.req_first),
      .req_boc         (mon.req_boc),
      .req_mag         (mon.req_mag),
      .req_energy_early(mon.req_energy_early),
      .req_energy_late (mon.req_energy_late),
      .req_side_early  (mon.req_side_early),
      .req_side_late   (mon.req_side_late),
      .req_phase_error (mon.req_phase_error),
      .req_nsamp       (mon.req_nsamp),
      .req_floor       (mon.req_floor),
      .req_cn0_offset  (mon.req_cn0_offset),
      .req_sat         (mon.req_sat),
      .req_sig_thr     (mon.req_sig_thr),
      .req_avg_shift   (mon.req_avg_shift),
      .req_slip_shift  (mon.req_slip_shift),
      .req_lock_on     (mon.req_lock_on),
      .req_lock_off    (mon.req_lock_off),
      .req_pli_thr     (mon.req_pli_thr),
      .req_slip_thr    (mon.req_slip_thr),
      .req_boc_cfg     (mon.req_boc_cfg),
      .rsp_valid       (mon.rsp_valid),
      .rsp_tag         (mon.rsp_tag),
      .rsp_code_lock   (mon.rsp_code_lock),
      .rsp_lock_rise   (mon.rsp_lock_rise),
      .rsp_carrier_lock(mon.rsp_carrier_lock),
      .rsp_cn0         (mon.rsp_cn0),
      .rsp_sat         (mon.rsp_sat),
      .rsp_side_peak   (mon.rsp_side_peak),
      .rsp_slip        (mon.rsp_slip),
      .rsp_recovery    (mon.rsp_recovery),
      .rsp_hold        (mon.rsp_hold),
      .rsp_step        (mon.rsp_step),
      .rsp_failed      (mon.rsp_failed),
      .rsp_kappa       (mon.rsp_kappa),
      .front_channel   (mon.front_channel),
      .front_kappa     (mon.front_kappa)
  );

endmodule

// Ports of the monitor, flat; both sides of the check keep it as a box
module spt_lp_mon_box
  import spt_pkg::*;
  import spt_lp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            req_valid,
    input  logic                            req_marker,
    input  logic        [              2:0] req_tag,
    input  logic        [    CHANNEL_W-1:0] req_channel,
    input  logic                            req_first,
    input  logic                            req_boc,
    input  logic        [        MAG_W-1:0] req_mag,
    input  logic        [        MAG_W-1:0] req_energy_early,
    input  logic        [        MAG_W-1:0] req_energy_late,
    input  logic        [        MAG_W-1:0] req_side_early,
    input  logic        [        MAG_W-1:0] req_side_late,
    input  logic signed [      ANGLE_W-1:0] req_phase_error,
    input  logic        [      NSAMP_W-1:0] req_nsamp,
    input  logic        [NOISE_FLOOR_W-1:0] req_floor,
    input  logic signed [             15:0] req_cn0_offset,
    input  logic                            req_sat,
    input  logic        [              7:0] req_sig_thr,
    input  logic        [              3:0] req_avg_shift,
    input  logic        [              3:0] req_slip_shift,
    input  logic        [              7:0] req_lock_on,
    input  logic        [              7:0] req_lock_off,
    input  logic        [             15:0] req_pli_thr,
    input  logic        [              7:0] req_slip_thr,
    input  boc_cfg_t                        req_boc_cfg,
    output logic                            rsp_valid,
    output logic        [              2:0] rsp_tag,
    output logic                            rsp_code_lock,
    output logic                            rsp_lock_rise,
    output logic                            rsp_carrier_lock,
    output logic        [             15:0] rsp_cn0,
    output logic                            rsp_sat,
    output logic                            rsp_side_peak,
    output logic                            rsp_slip,
    output logic                            rsp_recovery,
    output logic                            rsp_hold,
    output logic signed [       STEP_W-1:0] rsp_step,
    output logic                            rsp_failed,
    output logic        [              7:0] rsp_kappa,
    input  logic        [    CHANNEL_W-1:0] front_channel,
    output logic        [              7:0] front_kappa
);
endmodule
