// Correlator: carrier wipe-off, accumulators, dump and marker records

module spt_cor
  import spt_pkg::*;
#(
  parameter bit VEVL_ENABLE = 1
) (
  input logic               clk,
  input logic               rst_n,
        spt_corr_if.cor     corr,
  input logic [POWER_W-1:0] power_ref,
        spt_dump_if.engine  dump
);

  localparam int unsigned LEVEL_W = 5;
  localparam int unsigned WIPED_W = 10;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned HALF_SAMPLE_W = SAMPLE_W / 2;
  localparam logic [NSAMP_W-1:0] NSAMP_MAX = '1;

  // wiped sample stage
  logic                       wipe_valid_q;
  logic signed [WIPED_W-1:0]  wipe_re_q;
  logic signed [WIPED_W-1:0]  wipe_im_q;
  logic [NUM_CORR-1:0]        wipe_open_q;
  logic [NUM_CORR-1:0]        wipe_negate_q;
  logic [OFFSET_W-1:0]        wipe_offset_q;
  logic [GEN_W-1:0]           wipe_gen_q;
  logic                       wipe_dump_q;
  logic                       wipe_marker_q;
  logic                       wipe_last_q;

  // record control
  logic                       marker_wait_q;
  logic                       last_wait_q;
  logic                       drained_q;
  logic [NSAMP_W-1:0]         nsamp_q;

  logic signed [LEVEL_W-1:0]  level_i;
  logic signed [LEVEL_W-1:0]  level_q;
  logic signed [3:0]          carrier_cos;
  logic signed [3:0]          carrier_sin;
  logic signed [WIPED_W-1:0]  wiped_re;
  logic signed [WIPED_W-1:0]  wiped_im;

  logic                       restart;
  logic                       dump_now;
  logic                       marker_now;
  logic                       marker_hold;
  logic                       record_due;
  logic                       push;
  dump_rec_t                  dump_rec;
  dump_rec_t                  marker_rec;
  dump_rec_t                  push_rec;
  logic                       fifo_full;
  acc_set_t                   acc;
  logic [NUM_CORR-1:0]        sat;

  // wipe off the carrier, levels 2v+1
  assign level_i     = signed'({corr.beat_sample[HALF_SAMPLE_W-1:0], 1'b1});
  assign level_q     = signed'({corr.beat_sample[SAMPLE_W-1:HALF_SAMPLE_W], 1'b1});
  assign carrier_cos = CARRIER_COS[corr.beat_phase];
  assign carrier_sin = CARRIER_SIN[corr.beat_phase];
  assign wiped_re    = WIPED_W'(level_i) * WIPED_W'(carrier_cos) + WIPED_W'(level_q) * WIPED_W'(carrier_sin);
  assign wiped_im    = WIPED_W'(level_q) * WIPED_W'(carrier_cos) - WIPED_W'(level_i) * WIPED_W'(carrier_sin);

  always_ff @(posedge clk) begin
    if (!rst_n || corr.start || corr.flush) wipe_valid_q <= 1'b0;
    else wipe_valid_q <= corr.beat_valid;
  end

  always_ff @(posedge clk) begin
    if (corr.beat_valid) begin
      wipe_re_q     <= wiped_re;
      wipe_im_q     <= wiped_im;
      wipe_open_q   <= corr.beat_open;
      wipe_negate_q <= corr.beat_negate;
      wipe_offset_q <= corr.beat_offset;
      wipe_gen_q    <= corr.beat_gen;
      wipe_dump_q   <= corr.beat_dump;
      wipe_marker_q <= corr.beat_marker;
      wipe_last_q   <= corr.beat_last;
    end
  end

  // accumulate, a new integration starts on the epoch sample
  assign restart = wipe_valid_q && wipe_dump_q;

  for (genvar index = 0; index < NUM_CORR; index++) begin : g_acc
    if (VEVL_ENABLE || (index != CORR_VE && index != CORR_VL)) begin : g_on
      spt_cor_acc #(
        .WIPED_W(WIPED_W)
      ) u_acc (
        .clk     (clk),
        .load    (corr.start),
        .load_acc(corr.start_acc[index]),
        .load_sat(corr.start_sat[index]),
        .step    (wipe_valid_q),
        .restart (restart),
        .open    (wipe_open_q[index]),
        .negate  (wipe_negate_q[index]),
        .wiped_re(wipe_re_q),
        .wiped_im(wipe_im_q),
        .acc     (acc[index]),
        .sat     (sat[index])
      );
    end else begin : g_off
      logic unused_inputs;
      assign unused_inputs = ^{corr.start_acc[index], corr.start_sat[index], wipe_open_q[index],
                               wipe_negate_q[index]};
      assign acc[index] = '0;
      assign sat[index] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (corr.start) nsamp_q <= corr.start_nsamp;
    else if (wipe_valid_q) begin
      if (restart) nsamp_q <= NSAMP_W'(1);
      else if (nsamp_q != NSAMP_MAX) nsamp_q <= nsamp_q + 1'b1;
    end
  end

  // form the records, the dump goes first when both fall on one sample
  always_comb begin
    dump_rec              = '0;
    dump_rec.kind         = REC_DUMP;
    dump_rec.channel      = corr.channel;
    dump_rec.session      = corr.session;
    dump_rec.gen          = wipe_gen_q;
    dump_rec.sample       = {corr.block_tag, wipe_offset_q};
    dump_rec.code_rate    = corr.code_rate;
    dump_rec.carrier_rate = corr.carrier_rate;
    dump_rec.acc          = acc;
    dump_rec.sat          = sat;
    dump_rec.nsamp        = nsamp_q;
    dump_rec.power_ref    = power_ref;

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

  assign dump_now    = restart;
  assign marker_now  = (wipe_valid_q && wipe_marker_q) || marker_wait_q;
  assign marker_hold = marker_now && dump_now;
  assign record_due  = !corr.mute && (dump_now || marker_now);
  assign push        = record_due && !fifo_full;
  assign push_rec    = dump_now ? dump_rec : marker_rec;

  always_ff @(posedge clk) begin
    if (!rst_n || corr.start || corr.flush) begin
      marker_wait_q <= 1'b0;
      last_wait_q   <= 1'b0;
      drained_q     <= 1'b0;
    end else begin
      marker_wait_q <= marker_hold;
      last_wait_q   <= (last_wait_q || (wipe_valid_q && wipe_last_q)) && marker_hold;
      drained_q     <= (last_wait_q || (wipe_valid_q && wipe_last_q)) && !marker_hold;
    end
  end

  spt_cor_fifo #(
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_rec  (push_rec),
    .pop       (dump.ready),
    .head_valid(dump.valid),
    .head_rec  (dump.rec),
    .full      (fifo_full)
  );

  // integration state back to the replica unit
  assign corr.acc     = acc;
  assign corr.sat     = sat;
  assign corr.nsamp   = nsamp_q;
  assign corr.drained = drained_q;

endmodule
