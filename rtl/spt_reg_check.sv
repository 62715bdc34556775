// Commit and start checks of the command sequencer

module spt_reg_check
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic clk,

    // Fields read for a commit
    input chan_fixed_t        fixed,
    input logic        [31:0] spacing,
    input logic        [ 7:0] kappa_pull,
    input logic        [ 7:0] kappa_track,
    input logic        [15:0] rec_step,
    input logic        [ 7:0] rec_count,
    input logic        [ 3:0] avg_shift,
    input logic        [ 7:0] settle,

    // The channel's running configuration
    input logic        sel_running,
    input chan_fixed_t sel_fixed,

    // Handover fields read for a start, and the block being filled
    input logic [           31:0] ho_start,
    input logic [CODE_CHIP_W-1:0] ho_chip,
    input logic [CODE_CHIP_W-1:0] ho_echip,
    input logic [            7:0] ho_ecount,
    input logic [SEC_INDEX_W-1:0] ho_sec,
    input logic [BLOCK_TAG_W-1:0] fill_block,

    output logic commit_bad,
    output logic bad_handover,
    output logic start_late
);

  localparam int unsigned M_W = 4;
  localparam int unsigned KAPPA_W = 8;
  localparam int unsigned FACTOR_W = KAPPA_W + 2;
  localparam int unsigned LIMIT_W = KAPPA_W + 1;
  localparam int unsigned SPACING_W = 31;
  localparam int unsigned SPREAD_W = M_W + SPACING_W;
  localparam int unsigned SPLIT = 18;
  localparam int unsigned SPREAD_LOW_W = M_W + SPLIT;
  localparam int unsigned SPREAD_HIGH_W = SPREAD_W - SPLIT;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned NUM_CHUNKS = 3;
  localparam int unsigned PART_W = FACTOR_W / 2;
  localparam int unsigned NUM_PARTS = 2;
  localparam int unsigned CHUNK_PART_W = CHUNK_W + PART_W;
  localparam int unsigned CHUNK_PRODUCT_W = CHUNK_W + FACTOR_W;
  localparam int unsigned SPREAD_PAD_W = NUM_CHUNKS * CHUNK_W;
  localparam int unsigned TOP_W = CHUNK_PRODUCT_W + 1;
  localparam int unsigned TOP_SHIFT = 32 - (NUM_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned EPOCH_PRODUCT_W = 8 + CODE_CHIP_W;
  localparam int unsigned NUM_KAPPA = 2;
  localparam int unsigned KAPPA_PULL = 0;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned STEP_SHIFT = 16;
  localparam int unsigned SWEEP_W = COUNT_W + STEP_W;
  localparam int unsigned SWEEP_TOP_W = SWEEP_W - STEP_SHIFT;
  localparam int unsigned SWEEP_CHIPS = 3;
  localparam int unsigned SWEEP_CHIPS_MAX = 4;
  localparam int unsigned PULL_SPAN_W = M_W + STEP_W;
  localparam int unsigned NUM_PULL_CHUNKS = 2;
  localparam int unsigned PULL_CHUNK_W = PULL_SPAN_W / NUM_PULL_CHUNKS;
  localparam int unsigned PULL_PART_W = PULL_CHUNK_W + PART_W;
  localparam int unsigned PULL_PRODUCT_W = PULL_CHUNK_W + FACTOR_W;
  localparam int unsigned PULL_TOP_W = PULL_SPAN_W + FACTOR_W - STEP_SHIFT;
  localparam logic [CODE_CHIP_W-1:0] CODE_LEN_MAX = CODE_CHIP_W'(MAX_CODE_LEN);
  localparam logic [SEC_LEN_W-1:0] SEC_LEN_MAX = SEC_LEN_W'(MAX_SEC_LEN);

  // Commit checks
  logic [        KAPPA_W-1:0] kappa           [      NUM_KAPPA];
  logic                       bad_field_q;
  logic                       bad_running_q;
  logic                       bad_field_b_q;
  logic                       bad_epochs_q;
  logic                       boc_a_q;
  logic                       boc_b_q;
  logic                       boc_c_q;
  logic [EPOCH_PRODUCT_W-1:0] epoch_product_q;
  logic [            M_W-1:0] mode_m_q;
  logic [   SPREAD_LOW_W-1:0] spread_low_q;
  logic [  SPREAD_HIGH_W-1:0] spread_high_q;
  logic [   SPREAD_PAD_W-1:0] spread_q;
  logic [       FACTOR_W-1:0] factor_a_q      [      NUM_KAPPA];
  logic [        LIMIT_W-1:0] limit_a_q       [      NUM_KAPPA];
  logic [        LIMIT_W-1:0] limit_b_q       [      NUM_KAPPA];
  logic [        LIMIT_W-1:0] limit_c_q       [      NUM_KAPPA];
  logic [   CHUNK_PART_W-1:0] chunk_part_q    [      NUM_KAPPA] [NUM_CHUNKS] [NUM_PARTS];
  logic [CHUNK_PRODUCT_W-1:0] chunk_product_q [      NUM_KAPPA] [NUM_CHUNKS];
  logic [          TOP_W-1:0] middle_q        [      NUM_KAPPA];
  logic [          TOP_W-1:0] top_q           [      NUM_KAPPA];
  logic [    PULL_SPAN_W-1:0] pull_span_q;
  logic [    PULL_PART_W-1:0] pull_part_q     [NUM_PULL_CHUNKS] [ NUM_PARTS];
  logic [ PULL_PRODUCT_W-1:0] pull_product_q  [NUM_PULL_CHUNKS];
  logic [     PULL_TOP_W-1:0] pull_top;
  logic [    SWEEP_TOP_W-1:0] sweep_top_q;
  logic                       no_offsets_q;
  logic                       short_sweep_q;
  logic                       bad_settle_q;
  logic                       bad_recovery_q;
  logic                       bad_config_b;
  logic                       bad_config_c_q;
  logic                       bad_kappa;

  // Start checks
  logic                       bad_handover_q;
  logic [    BLOCK_TAG_W-1:0] lead_q;

  assign kappa[0] = kappa_pull;
  assign kappa[1] = kappa_track;

  // Check the fields, first stage, with a sine-BOC SETTLE below 2^AVG_SHIFT refused
  always_ff @(posedge clk) begin
    bad_settle_q <= fixed.boc && ((settle >> avg_shift) == '0);
    bad_field_q <= (fixed.boc && (fixed.boc_m[0] || (fixed.boc_m < 4'd2)
                                  || (fixed.boc_m > 4'd12)))
                || (fixed.code_len == '0) || (fixed.code_len > CODE_LEN_MAX)
                || (fixed.epoch_len == '0) || (fixed.integ_epochs == '0)
                || (fixed.sec_len > SEC_LEN_MAX)
                || (!SECONDARY_ENABLE && (fixed.sec_len != '0))
                || spacing[31];
    bad_running_q <= sel_running && ((fixed.boc != sel_fixed.boc)
                                     || (fixed.boc_m != sel_fixed.boc_m)
                                     || (fixed.code_len != sel_fixed.code_len)
                                     || (fixed.epoch_len != sel_fixed.epoch_len)
                                     || (fixed.sec_len != sel_fixed.sec_len)
                                     || (fixed.epochs_per_code != sel_fixed.epochs_per_code));
    epoch_product_q <= fixed.epochs_per_code * fixed.epoch_len;
    mode_m_q <= fixed.boc_m;
    boc_a_q <= fixed.boc;
    for (int k = 0; k < NUM_KAPPA; k++) begin
      factor_a_q[k] <= FACTOR_W'(512) - FACTOR_W'(kappa[k]);
      limit_a_q[k]  <= LIMIT_W'(256) - LIMIT_W'(kappa[k]);
    end
  end

  // Kappa rule M * SPACING * (512 - k) >= 2^32 * (256 - k), in products of 12-bit chunks
  // The mode, spacing and kappa words are read more than 20 cycles before the decision, so this
  // pipeline may run deeper than the six check cycles.
  always_ff @(posedge clk) begin
    bad_field_b_q <= bad_field_q || bad_running_q || bad_settle_q;
    bad_epochs_q <= epoch_product_q != EPOCH_PRODUCT_W'(fixed.code_len);
    boc_b_q <= boc_a_q;
    boc_c_q <= boc_b_q;
    bad_config_c_q <= bad_config_b;
    spread_low_q <= mode_m_q * spacing[SPLIT-1:0];
    spread_high_q <= mode_m_q * spacing[SPACING_W-1:SPLIT];
    spread_q <= SPREAD_PAD_W'({
      spread_high_q + SPREAD_HIGH_W'(spread_low_q[SPREAD_LOW_W-1:SPLIT]), spread_low_q[SPLIT-1:0]
    });
    for (int k = 0; k < NUM_KAPPA; k++) begin
      for (int chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          chunk_part_q[k][chunk][part] <= spread_q[chunk*CHUNK_W+:CHUNK_W]
                                        * factor_a_q[k][part*PART_W+:PART_W];
        end
        chunk_product_q[k][chunk] <= CHUNK_PRODUCT_W'(chunk_part_q[k][chunk][0])
                                   + (CHUNK_PRODUCT_W'(chunk_part_q[k][chunk][1]) << PART_W);
      end
      middle_q[k] <= TOP_W'(chunk_product_q[k][1]) + TOP_W'(chunk_product_q[k][0] >> CHUNK_W);
      top_q[k] <= TOP_W'(chunk_product_q[k][2]) + TOP_W'(middle_q[k] >> CHUNK_W);
      limit_b_q[k] <= limit_a_q[k];
      limit_c_q[k] <= limit_b_q[k];
    end
  end

  // Check the recovery step against the pull-in kappa and the sweep against three chips.
  // COUNT 0 is refused, because (COUNT - 1) * STEP is then negative. The recovery word is read
  // third to last, so this pipeline has two cycles to spare.
  always_ff @(posedge clk) begin
    pull_span_q  <= mode_m_q * rec_step;
    sweep_top_q  <= SWEEP_TOP_W'((SWEEP_W'(rec_count - 1'b1) * rec_step) >> STEP_SHIFT);
    no_offsets_q <= rec_count == '0;
    for (int chunk = 0; chunk < NUM_PULL_CHUNKS; chunk++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        pull_part_q[chunk][part] <= pull_span_q[chunk*PULL_CHUNK_W+:PULL_CHUNK_W]
                                  * factor_a_q[KAPPA_PULL][part*PART_W+:PART_W];
      end
      pull_product_q[chunk] <= PULL_PRODUCT_W'(pull_part_q[chunk][0])
                             + (PULL_PRODUCT_W'(pull_part_q[chunk][1]) << PART_W);
    end
    short_sweep_q  <= no_offsets_q || (sweep_top_q < SWEEP_TOP_W'(SWEEP_CHIPS))
                   || (sweep_top_q >= SWEEP_TOP_W'(SWEEP_CHIPS_MAX));
    bad_recovery_q <= short_sweep_q || (pull_top >= PULL_TOP_W'(limit_b_q[KAPPA_PULL]));
  end

  assign pull_top = PULL_TOP_W'((pull_product_q[1] + (pull_product_q[0] >> PULL_CHUNK_W))
                                >> (STEP_SHIFT - PULL_CHUNK_W));

  assign bad_config_b = bad_field_b_q || bad_epochs_q;

  always_comb begin
    bad_kappa = 1'b0;
    for (int k = 0; k < NUM_KAPPA; k++) begin
      bad_kappa |= (top_q[k] >> TOP_SHIFT) >= TOP_W'(limit_c_q[k]);
    end
  end

  assign commit_bad = bad_config_c_q || (boc_c_q && (bad_kappa || bad_recovery_q));

  // Check the handover against the committed configuration
  always_ff @(posedge clk) begin
    bad_handover_q <= (ho_chip >= sel_fixed.code_len) || (ho_echip >= sel_fixed.epoch_len)
                   || (ho_ecount >= sel_fixed.integ_epochs)
                   || ((sel_fixed.sec_len != '0) ? (SEC_LEN_W'(ho_sec) >= sel_fixed.sec_len)
                                                 : (ho_sec != '0));
    lead_q <= ho_start - fill_block;
  end

  assign start_late   = lead_q[BLOCK_TAG_W-1] || (lead_q == '0);
  assign bad_handover = bad_handover_q;

endmodule
