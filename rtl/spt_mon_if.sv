// Loop processor to lock monitor

interface spt_mon_if
  import spt_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n
);

  // Request, one a dump or marker
  logic                        req_valid;
  logic                        req_marker;
  logic        [    TAG_W-1:0] req_tag;
  logic        [CHANNEL_W-1:0] req_channel;
  logic                        req_first;
  logic        [    MAG_W-1:0] req_mag;
  logic signed [  ANGLE_W-1:0] req_phase_error;
  logic        [  NSAMP_W-1:0] req_nsamp;
  logic        [  POWER_W-1:0] req_power_ref;
  logic                        req_sat;
  logic        [          7:0] req_sig_thr;
  logic        [          3:0] req_avg_shift;
  logic        [          7:0] req_lock_on;
  logic        [          7:0] req_lock_off;
  logic        [         15:0] req_pli_thr;

  // Response, tagged with its request
  logic                        rsp_valid;
  logic        [    TAG_W-1:0] rsp_tag;
  logic                        rsp_code_lock;
  logic                        rsp_carrier_lock;
  logic        [         15:0] rsp_cn0;
  logic                        rsp_sat;

  modport lp(
      output req_valid,
      output req_marker,
      output req_tag,
      output req_channel,
      output req_first,
      output req_mag,
      output req_phase_error,
      output req_nsamp,
      output req_power_ref,
      output req_sat,
      output req_sig_thr,
      output req_avg_shift,
      output req_lock_on,
      output req_lock_off,
      output req_pli_thr,
      input rsp_valid,
      input rsp_tag,
      input rsp_code_lock,
      input rsp_carrier_lock,
      input rsp_cn0,
      input rsp_sat
  );

  modport mon(
      input req_valid,
      input req_marker,
      input req_tag,
      input req_channel,
      input req_first,
      input req_mag,
      input req_phase_error,
      input req_nsamp,
      input req_power_ref,
      input req_sat,
      input req_sig_thr,
      input req_avg_shift,
      input req_lock_on,
      input req_lock_off,
      input req_pli_thr,
      output rsp_valid,
      output rsp_tag,
      output rsp_code_lock,
      output rsp_carrier_lock,
      output rsp_cn0,
      output rsp_sat
  );

endinterface
