// Correlator

module spt_cor
  import spt_pkg::*;
#(
    parameter bit VEVL_ENABLE = 1
) (
    input logic                            clk,
    input logic                            rst_n,
          spt_corr_if.cor                  corr,
    input logic              [POWER_W-1:0] power_ref,
          spt_dump_if.engine               dump
);

  localparam int unsigned LEVEL_W = 5;
  localparam int unsigned WIPED_W = 10;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned HALF_SAMPLE_W = SAMPLE_W / 2;
  localparam logic [NSAMP_W-1:0] NSAMP_MAX = '1;

  logic signed [ WIPED_W-1:0] wiped_re_q;
  logic signed [ WIPED_W-1:0] wiped_im_q;
  logic        [ NSAMP_W-1:0] nsamp_q;
  logic                       drained_q;

  logic signed [ LEVEL_W-1:0] level_i;
  logic signed [ LEVEL_W-1:0] level_q;
  logic signed [         3:0] carrier_cos;
  logic signed [         3:0] carrier_sin;
  logic signed [ WIPED_W-1:0] wiped_re;
  logic signed [ WIPED_W-1:0] wiped_im;

  logic                       restart;
  logic                       marker_now;
  logic                       record_due;
  logic                       push_first;
  logic                       push_second;
  dump_rec_t                  dump_rec;
  dump_rec_t                  marker_rec;
  dump_rec_t                  first_rec;
  logic                       fifo_room;
  acc_set_t                   acc;
  logic        [NUM_CORR-1:0] sat;

  // wipe off the carrier, levels 2v+1
  assign level_i = signed'({corr.wipe_sample[HALF_SAMPLE_W-1:0], 1'b1});
  assign level_q = signed'({corr.wipe_sample[SAMPLE_W-1:HALF_SAMPLE_W], 1'b1});
  assign carrier_cos = CARRIER_COS[corr.wipe_phase];
  assign carrier_sin = CARRIER_SIN[corr.wipe_phase];
  assign wiped_re    = WIPED_W'(level_i) * WIPED_W'(carrier_cos) + WIPED_W'(level_q) * WIPED_W'(carrier_sin);
  assign wiped_im    = WIPED_W'(level_q) * WIPED_W'(carrier_cos) - WIPED_W'(level_i) * WIPED_W'(carrier_sin);

  always_ff @(posedge clk) begin
    wiped_re_q <= wiped_re;
    wiped_im_q <= wiped_im;
  end

  // accumulate, a new integration starts on the epoch sample
  // The accumulators move only on a beat, so the dump flag alone restarts them, straight from
  // its flop.
  assign restart = corr.beat_valid && corr.beat_dump;

  for (genvar index = 0; index < NUM_CORR; index++) begin : g_acc
    if (VEVL_ENABLE || (index != CORR_VE && index != CORR_VL)) begin : g_on
      spt_cor_acc #(
          .WIPED_W(WIPED_W)
      ) u_acc (
          .clk     (clk),
          .load    (corr.start),
          .load_acc(corr.start_acc[index]),
          .load_sat(corr.start_sat[index]),
          .step    (corr.beat_valid),
          .restart (corr.beat_dump),
          .open    (corr.beat_open[index]),
          .negate  (corr.beat_negate[index]),
          .wiped_re(wiped_re_q),
          .wiped_im(wiped_im_q),
          .acc     (acc[index]),
          .sat     (sat[index])
      );
    end else begin : g_off
      logic unused_inputs;
      assign unused_inputs = ^{corr.start_acc[index], corr.start_sat[index], corr.beat_open[index],
                               corr.beat_negate[index]};
      assign acc[index] = '0;
      assign sat[index] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (corr.start) nsamp_q <= corr.start_nsamp;
    else if (corr.beat_valid) begin
      if (restart) nsamp_q <= NSAMP_W'(1);
      else if (nsamp_q != NSAMP_MAX) nsamp_q <= nsamp_q + 1'b1;
    end
  end

  // form the records
  always_comb begin
    dump_rec                  = '0;
    dump_rec.kind             = REC_DUMP;
    dump_rec.channel          = corr.channel;
    dump_rec.session          = corr.session;
    dump_rec.gen              = corr.beat_gen;
    dump_rec.sample           = {corr.block_tag, corr.beat_offset};
    dump_rec.code_rate        = corr.code_rate;
    dump_rec.carrier_rate     = corr.carrier_rate;
    dump_rec.acc              = acc;
    dump_rec.sat              = sat;
    dump_rec.nsamp            = nsamp_q;
    dump_rec.power_ref        = power_ref;

    marker_rec                = '0;
    marker_rec.kind           = REC_MARKER;
    marker_rec.channel        = corr.channel;
    marker_rec.session        = corr.session;
    marker_rec.gen            = corr.marker_gen;
    marker_rec.sample         = {corr.block_tag, corr.marker_offset};
    marker_rec.code_rate      = corr.code_rate;
    marker_rec.carrier_rate   = corr.carrier_rate;
    marker_rec.code_chip      = corr.marker_chip;
    marker_rec.code_frac      = corr.marker_frac;
    marker_rec.carrier_phase  = corr.marker_phase;
    marker_rec.carrier_cycles = corr.marker_cycles;
    marker_rec.sec_index      = corr.marker_sec;
    marker_rec.corr_count     = corr.marker_count;
  end

  // push the dump ahead of a marker of the same sample
  assign marker_now  = corr.beat_valid && corr.beat_marker;
  assign record_due  = !corr.mute && (restart || marker_now);
  assign push_first  = record_due && fifo_room;
  assign push_second = restart && marker_now;
  assign first_rec   = restart ? dump_rec : marker_rec;

  always_ff @(posedge clk) begin
    if (!rst_n || corr.start || corr.flush) drained_q <= 1'b0;
    else drained_q <= corr.beat_valid && corr.beat_last;
  end

  spt_cor_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_first (push_first),
      .first_rec  (first_rec),
      .push_second(push_second),
      .second_rec (marker_rec),
      .pop        (dump.ready),
      .head_valid (dump.valid),
      .head_rec   (dump.rec),
      .room       (fifo_room)
  );

  // return the integration state to the replica unit
  assign corr.acc     = acc;
  assign corr.sat     = sat;
  assign corr.nsamp   = nsamp_q;
  assign corr.drained = drained_q;

endmodule
