// Replica positions and integrator gates

module spt_rep_gate
  import spt_pkg::*;
#(
    parameter bit VEVL_ENABLE = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       boc_old,
    input  logic [                3:0] m_old,
    input  logic [               31:0] spacing_old,
    input  logic                       boc_new,
    input  logic [                3:0] m_new,
    input  logic [               31:0] spacing_new,
    input  logic                       in_valid,
    input  logic                       in_new_cfg,
    input  logic [               31:0] in_frac,
    input  logic [                2:0] in_window,
    input  logic [       SAMPLE_W-1:0] in_sample,
    input  logic [CARRIER_INDEX_W-1:0] in_phase,
    input  logic [       OFFSET_W-1:0] in_offset,
    input  logic [          GEN_W-1:0] in_gen,
    input  logic                       in_dump,
    input  logic                       in_marker,
    input  logic                       in_last,
    output logic [       SAMPLE_W-1:0] wipe_sample,
    output logic [CARRIER_INDEX_W-1:0] wipe_phase,
    output logic                       beat_valid,
    output logic [       NUM_CORR-1:0] beat_open,
    output logic [       NUM_CORR-1:0] beat_negate,
    output logic [       OFFSET_W-1:0] beat_offset,
    output logic [          GEN_W-1:0] beat_gen,
    output logic                       beat_dump,
    output logic                       beat_marker,
    output logic                       beat_last
);

  localparam int unsigned FRAC_W = 32;
  localparam int unsigned M_W = 4;
  localparam int unsigned SUB_W = FRAC_W + M_W;
  localparam int unsigned NUM_POS = 5;
  localparam int unsigned POS_E = 0;
  localparam int unsigned POS_L = 1;
  localparam int unsigned POS_P = 2;
  localparam int unsigned POS_VE = 3;
  localparam int unsigned POS_VL = 4;
  localparam int unsigned WIN_BEHIND = 0;
  localparam int unsigned WIN_PROMPT = 1;
  localparam int unsigned WIN_AHEAD = 2;

  typedef struct packed {
    logic [SAMPLE_W-1:0] sample;
    logic [CARRIER_INDEX_W-1:0]  phase;
    logic [OFFSET_W-1:0]         offset;
    logic [GEN_W-1:0]            gen;
    logic                        dump;
    logic                        marker;
    logic                        last;
  } side_t;

  // first stage, prompt state and the configuration of its sample
  logic                 s1_valid_q;
  logic                 s1_boc_q;
  logic  [     M_W-1:0] s1_m_q;
  logic  [  FRAC_W-1:0] s1_spacing_q;
  logic  [  FRAC_W-1:0] s1_very_q;
  logic  [  FRAC_W-1:0] s1_frac_q;
  logic  [         2:0] s1_window_q;
  side_t                s1_side_q;

  // second stage, replica fractions and chip bits
  logic                 s2_valid_q;
  logic  [  FRAC_W-1:0] s2_frac_q      [NUM_POS];
  logic  [ NUM_POS-1:0] s2_bit_q;
  logic                 s2_boc_q;
  logic  [     M_W-1:0] s2_m_q;
  side_t                s2_side_q;

  logic  [  FRAC_W-1:0] half_spacing;
  logic  [  FRAC_W-1:0] very_offset;
  logic  [    FRAC_W:0] early_sum;
  logic  [    FRAC_W:0] late_sum;
  logic  [    FRAC_W:0] very_early_sum;
  logic  [    FRAC_W:0] very_late_sum;
  logic  [  FRAC_W-1:0] pos_frac       [NUM_POS];
  logic  [ NUM_POS-1:0] pos_bit;
  logic                 in_boc;
  logic  [     M_W-1:0] in_m;

  logic  [     M_W-1:0] sub_index      [NUM_POS];
  logic  [ NUM_POS-1:0] sub_first;
  logic  [ NUM_POS-1:0] sub_final;
  logic  [ NUM_POS-1:0] sub_odd;
  logic  [NUM_CORR-1:0] open;
  logic  [NUM_CORR-1:0] negate;

  // pick the configuration of each accepted sample
  assign in_boc = in_new_cfg ? boc_new : boc_old;
  assign in_m   = in_new_cfg ? m_new : m_old;

  // register the prompt state of each accepted sample
  always_ff @(posedge clk) begin
    if (!rst_n || flush) s1_valid_q <= 1'b0;
    else s1_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_frac_q <= in_frac;
      s1_window_q <= in_window;
      s1_boc_q <= in_boc;
      s1_m_q <= in_m;
      s1_spacing_q <= in_new_cfg ? spacing_new : spacing_old;
      s1_very_q <= ve_offset(in_boc, in_m);
      s1_side_q <= '{
          sample : in_sample,
          phase: in_phase,
          offset: in_offset,
          gen: in_gen,
          dump: in_dump,
          marker: in_marker,
          last: in_last
      };
    end
  end

  // offset the prompt fraction, the carry or borrow picks the chip
  assign half_spacing   = s1_spacing_q;
  assign very_offset    = s1_very_q;

  assign early_sum      = {1'b0, s1_frac_q} + {1'b0, half_spacing};
  assign late_sum       = {1'b0, s1_frac_q} - {1'b0, half_spacing};
  assign very_early_sum = {1'b0, s1_frac_q} + {1'b0, very_offset};
  assign very_late_sum  = {1'b0, s1_frac_q} - {1'b0, very_offset};

  always_comb begin
    pos_frac[POS_E]  = early_sum[FRAC_W-1:0];
    pos_frac[POS_L]  = late_sum[FRAC_W-1:0];
    pos_frac[POS_P]  = s1_frac_q;
    pos_frac[POS_VE] = very_early_sum[FRAC_W-1:0];
    pos_frac[POS_VL] = very_late_sum[FRAC_W-1:0];
    pos_bit[POS_E]   = early_sum[FRAC_W] ? s1_window_q[WIN_AHEAD] : s1_window_q[WIN_PROMPT];
    pos_bit[POS_L]   = late_sum[FRAC_W] ? s1_window_q[WIN_BEHIND] : s1_window_q[WIN_PROMPT];
    pos_bit[POS_P]   = s1_window_q[WIN_PROMPT];
    pos_bit[POS_VE]  = very_early_sum[FRAC_W] ? s1_window_q[WIN_AHEAD] : s1_window_q[WIN_PROMPT];
    pos_bit[POS_VL]  = very_late_sum[FRAC_W] ? s1_window_q[WIN_BEHIND] : s1_window_q[WIN_PROMPT];
    if (!VEVL_ENABLE) begin
      pos_frac[POS_VE] = '0;
      pos_frac[POS_VL] = '0;
      pos_bit[POS_VE]  = 1'b0;
      pos_bit[POS_VL]  = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) s2_valid_q <= 1'b0;
    else s2_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      for (int pos = 0; pos < NUM_POS; pos++) s2_frac_q[pos] <= pos_frac[pos];
      s2_bit_q  <= pos_bit;
      s2_boc_q  <= s1_boc_q;
      s2_m_q    <= s1_m_q;
      s2_side_q <= s1_side_q;
    end
  end

  // find the sub-chip index of each replica, (f * M) >> 32
  always_comb begin
    for (int pos = 0; pos < NUM_POS; pos++) begin
      logic [SUB_W-1:0] product;
      product        = {{M_W{1'b0}}, s2_frac_q[pos]} * {{FRAC_W{1'b0}}, s2_m_q};
      sub_index[pos] = M_W'(product >> FRAC_W);
      sub_first[pos] = (sub_index[pos] == '0);
      sub_final[pos] = (sub_index[pos] == s2_m_q - 1'b1);
      sub_odd[pos]   = sub_index[pos][0];
    end
  end

  // open the gates and apply the chip level and subcarrier
  always_comb begin
    open            = '0;
    negate          = '0;
    open[CORR_E1]   = !s2_boc_q || sub_first[POS_E];
    open[CORR_E2]   = s2_boc_q && sub_final[POS_E];
    open[CORR_L1]   = !s2_boc_q || sub_first[POS_L];
    open[CORR_L2]   = s2_boc_q && sub_final[POS_L];
    open[CORR_P]    = 1'b1;
    negate[CORR_E1] = s2_bit_q[POS_E];
    negate[CORR_E2] = s2_bit_q[POS_E];
    negate[CORR_L1] = s2_bit_q[POS_L];
    negate[CORR_L2] = s2_bit_q[POS_L];
    negate[CORR_P]  = s2_bit_q[POS_P] ^ (s2_boc_q && sub_odd[POS_P]);
    if (VEVL_ENABLE) begin
      open[CORR_VE]   = 1'b1;
      open[CORR_VL]   = 1'b1;
      negate[CORR_VE] = s2_bit_q[POS_VE] ^ (s2_boc_q && sub_odd[POS_VE]);
      negate[CORR_VL] = s2_bit_q[POS_VL] ^ (s2_boc_q && sub_odd[POS_VL]);
    end
  end

  // hand the sample over a cycle early, the correlator wipes it off meanwhile
  assign wipe_sample = s2_side_q.sample;
  assign wipe_phase  = s2_side_q.phase;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) beat_valid <= 1'b0;
    else beat_valid <= s2_valid_q;
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      beat_open   <= open;
      beat_negate <= negate;
      beat_offset <= s2_side_q.offset;
      beat_gen    <= s2_side_q.gen;
      beat_dump   <= s2_side_q.dump;
      beat_marker <= s2_side_q.marker;
      beat_last   <= s2_side_q.last;
    end
  end

endmodule
