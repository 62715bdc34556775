// Replica unit to correlator

interface spt_corr_if
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // slot start and abort
  logic                              start;
  logic                              flush;
  acc_set_t                          start_acc;
  logic        [       NUM_CORR-1:0] start_sat;
  logic        [        NSAMP_W-1:0] start_nsamp;

  // record header, held for the slot
  logic        [      CHANNEL_W-1:0] channel;
  logic        [      SESSION_W-1:0] session;
  logic        [    BLOCK_TAG_W-1:0] block_tag;
  logic        [               31:0] code_rate;
  logic signed [               31:0] carrier_rate;
  logic                              mute;

  // sample and carrier phase, one cycle ahead of their beat
  logic        [       SAMPLE_W-1:0] wipe_sample;
  logic        [CARRIER_INDEX_W-1:0] wipe_phase;

  // replica beat, one a correlated sample
  logic                              beat_valid;
  logic        [       NUM_CORR-1:0] beat_open;
  logic        [       NUM_CORR-1:0] beat_negate;
  logic        [       OFFSET_W-1:0] beat_offset;
  logic        [          GEN_W-1:0] beat_gen;
  logic                              beat_dump;
  logic                              beat_marker;
  logic                              beat_last;

  // measurement sample capture
  logic        [       OFFSET_W-1:0] marker_offset;
  logic        [          GEN_W-1:0] marker_gen;
  logic        [    CODE_CHIP_W-1:0] marker_chip;
  logic        [               31:0] marker_frac;
  logic        [    SEC_INDEX_W-1:0] marker_sec;
  logic        [               31:0] marker_phase;
  logic signed [               31:0] marker_cycles;
  logic        [   CORR_COUNT_W-1:0] marker_count;

  // integration state and slot end
  acc_set_t                          acc;
  logic        [       NUM_CORR-1:0] sat;
  logic        [        NSAMP_W-1:0] nsamp;
  logic                              drained;

  modport rep(
      output start,
      output flush,
      output start_acc,
      output start_sat,
      output start_nsamp,
      output channel,
      output session,
      output block_tag,
      output code_rate,
      output carrier_rate,
      output mute,
      output wipe_sample,
      output wipe_phase,
      output beat_valid,
      output beat_open,
      output beat_negate,
      output beat_offset,
      output beat_gen,
      output beat_dump,
      output beat_marker,
      output beat_last,
      output marker_offset,
      output marker_gen,
      output marker_chip,
      output marker_frac,
      output marker_sec,
      output marker_phase,
      output marker_cycles,
      output marker_count,
      input acc,
      input sat,
      input nsamp,
      input drained
  );

  modport cor(
      input start,
      input flush,
      input start_acc,
      input start_sat,
      input start_nsamp,
      input channel,
      input session,
      input block_tag,
      input code_rate,
      input carrier_rate,
      input mute,
      input wipe_sample,
      input wipe_phase,
      input beat_valid,
      input beat_open,
      input beat_negate,
      input beat_offset,
      input beat_gen,
      input beat_dump,
      input beat_marker,
      input beat_last,
      input marker_offset,
      input marker_gen,
      input marker_chip,
      input marker_frac,
      input marker_sec,
      input marker_phase,
      input marker_cycles,
      input marker_count,
      output acc,
      output sat,
      output nsamp,
      output drained
  );

  modport monitor(
      input start,
      input flush,
      input mute,
      input beat_valid,
      input beat_dump,
      input beat_marker,
      input beat_last,
      input drained
  );

endinterface
