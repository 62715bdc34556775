// Loop processor to lock monitor

interface spt_mon_if
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n
);

  // Request, one a dump or marker
  logic                            req_valid;
  logic                            req_marker;
  logic        [        TAG_W-1:0] req_tag;
  logic        [    CHANNEL_W-1:0] req_channel;
  logic                            req_first;
  logic                            req_boc;
  logic        [        MAG_W-1:0] req_mag;
  logic        [        MAG_W-1:0] req_energy_early;
  logic        [        MAG_W-1:0] req_energy_late;
  logic        [        MAG_W-1:0] req_side_early;
  logic        [        MAG_W-1:0] req_side_late;
  logic signed [      ANGLE_W-1:0] req_phase_error;
  logic        [      NSAMP_W-1:0] req_nsamp;
  logic        [NOISE_FLOOR_W-1:0] req_floor;
  logic signed [             15:0] req_cn0_offset;
  logic                            req_sat;
  logic        [              7:0] req_sig_thr;
  logic        [              3:0] req_avg_shift;
  logic        [              3:0] req_slip_shift;
  logic        [              7:0] req_lock_on;
  logic        [              7:0] req_lock_off;
  logic        [             15:0] req_pli_thr;
  logic        [              7:0] req_slip_thr;
  boc_cfg_t                        req_boc_cfg;

  // Response, tagged with its request
  logic                            rsp_valid;
  logic        [        TAG_W-1:0] rsp_tag;
  logic                            rsp_code_lock;
  logic                            rsp_lock_rise;
  logic                            rsp_carrier_lock;
  logic        [             15:0] rsp_cn0;
  logic                            rsp_sat;
  logic                            rsp_side_peak;
  logic                            rsp_slip;
  logic                            rsp_recovery;
  logic                            rsp_hold;
  logic signed [       STEP_W-1:0] rsp_step;
  logic                            rsp_failed;
  logic        [              7:0] rsp_kappa;

  // Kappa of the channel of a dump being issued
  logic        [    CHANNEL_W-1:0] front_channel;
  logic        [              7:0] front_kappa;

  modport lp(
      output req_valid,
      output req_marker,
      output req_tag,
      output req_channel,
      output req_first,
      output req_boc,
      output req_mag,
      output req_energy_early,
      output req_energy_late,
      output req_side_early,
      output req_side_late,
      output req_phase_error,
      output req_nsamp,
      output req_floor,
      output req_cn0_offset,
      output req_sat,
      output req_sig_thr,
      output req_avg_shift,
      output req_slip_shift,
      output req_lock_on,
      output req_lock_off,
      output req_pli_thr,
      output req_slip_thr,
      output req_boc_cfg,
      input rsp_valid,
      input rsp_tag,
      input rsp_code_lock,
      input rsp_lock_rise,
      input rsp_carrier_lock,
      input rsp_cn0,
      input rsp_sat,
      input rsp_side_peak,
      input rsp_slip,
      input rsp_recovery,
      input rsp_hold,
      input rsp_step,
      input rsp_failed,
      input rsp_kappa,
      output front_channel,
      input front_kappa
  );

  modport mon(
      input req_valid,
      input req_marker,
      input req_tag,
      input req_channel,
      input req_first,
      input req_boc,
      input req_mag,
      input req_energy_early,
      input req_energy_late,
      input req_side_early,
      input req_side_late,
      input req_phase_error,
      input req_nsamp,
      input req_floor,
      input req_cn0_offset,
      input req_sat,
      input req_sig_thr,
      input req_avg_shift,
      input req_slip_shift,
      input req_lock_on,
      input req_lock_off,
      input req_pli_thr,
      input req_slip_thr,
      input req_boc_cfg,
      output rsp_valid,
      output rsp_tag,
      output rsp_code_lock,
      output rsp_lock_rise,
      output rsp_carrier_lock,
      output rsp_cn0,
      output rsp_sat,
      output rsp_side_peak,
      output rsp_slip,
      output rsp_recovery,
      output rsp_hold,
      output rsp_step,
      output rsp_failed,
      output rsp_kappa,
      input front_channel,
      output front_kappa
  );

endinterface
