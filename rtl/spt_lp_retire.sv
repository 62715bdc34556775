// Updates, status and measurement records of retired records

module spt_lp_retire
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_ENGINES  = 8,
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    // The record at retirement, unless a session change killed it
    input logic                          dump_valid,
    input logic                          marker_valid,
    input lp_rec_t                       record,
    input logic                          boc,
    input logic                          pilot,
    input logic        [            7:0] window,
    input mon_answer_t                   answer,
    input logic signed [           31:0] carrier_rate,
    input logic        [           31:0] code_rate,
    input logic        [LOCK_TIME_W-1:0] lock_time,

    // Session events release held records
    input logic                 sess_valid,
    input logic [CHANNEL_W-1:0] sess_channel,

    output logic       upd_valid [NUM_ENGINES],
    output nco_upd_t   upd,
    output logic       stat_valid,
    output lp_status_t status,
    output logic       rec_valid,
    output meas_rec_t  rec
);

  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;

  logic      [15:0] flags;
  meas_rec_t        meas;
  logic             unused_kind;

  // Send the update to the channel's engine, and the status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        upd_valid[e] <= 1'b0;
      end
      stat_valid <= 1'b0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        upd_valid[e] <= dump_valid && (record.channel[CHANNEL_W-1:SLOT_W] == ENGINE_W'(e));
      end
      stat_valid <= dump_valid;
    end
  end

  always_ff @(posedge clk) begin
    upd <= '{
        slot: record.channel[SLOT_W-1:0],
        session: record.session,
        apply_block: record.sample[SAMPLE_TAG_W-1:OFFSET_W] + BLOCK_TAG_W'(2),
        code_rate: code_rate,
        carrier_rate: carrier_rate,
        code_step: answer.step
    };
    status <= '{
        channel: record.channel,
        session: record.session,
        gen: record.gen,
        code_lock: answer.code_lock,
        carrier_lock: answer.carrier_lock,
        side_peak: answer.side_peak,
        recovery: answer.recovery,
        failed: answer.failed,
        cn0: answer.cn0
    };
  end

  // Record flags as the marker found them, kappa and the sine-BOC flags only for sine-BOC
  always_comb begin
    flags                    = '0;
    flags[FLAG_CODE_LOCK]    = answer.code_lock;
    flags[FLAG_CARRIER_LOCK] = answer.carrier_lock;
    flags[FLAG_CYCLE_SLIP]   = answer.slip;
    flags[FLAG_SATURATION]   = answer.sat;
    flags[FLAG_PILOT]        = pilot;
    if (boc) begin
      flags[FLAG_SIDE_PEAK] = answer.side_peak;
      flags[FLAG_RECOVERY]  = answer.recovery;
      flags[15:8]           = answer.kappa;
    end
  end

  assign meas = '{
          channel: record.channel,
          session: record.session,
          gen: record.gen,
          sample : record.sample,
          code_chip: record.code_chip,
          code_frac: record.code_frac,
          sec_index: record.sec_index,
          carrier_phase: record.carrier_phase,
          carrier_cycles: record.carrier_cycles,
          carrier_rate: record.carrier_rate,
          code_rate: record.code_rate,
          corr_count: record.corr_count,
          cn0: answer.cn0,
          flags: flags,
          lock_time: lock_time
      };

  // Hold records for the dumps behind them, and send every record
  spt_lp_hold #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .marker_valid  (marker_valid),
      .marker_rec    (meas),
      .marker_boc    (boc),
      .marker_window (window),
      .dump_valid    (dump_valid),
      .dump_channel  (record.channel),
      .dump_lock     (answer.code_lock),
      .dump_side_peak(boc && answer.side_peak),
      .dump_slip     (answer.slip),
      .sess_valid    (sess_valid),
      .sess_channel  (sess_channel),
      .out_valid     (rec_valid),
      .out_rec       (rec)
  );

  // The kind of the record is known from its valid
  assign unused_kind = record.kind == REC_MARKER;

endmodule
