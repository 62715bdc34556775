// Doppler wipe-off datapath

module spt_acq_seq_wipe
  import spt_acq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          beat_valid,
    input  logic                          beat_first,
    input  logic                          beat_last,
    input  logic        [            1:0] beat_lane,
    input  logic        [NCO_INDEX_W-1:0] beat_index,
    input  logic        [SNAP_WORD_W-1:0] snap_data,
    output logic                          out_valid,
    output logic                          out_first,
    output logic                          out_last,
    output logic signed [     WIPE_W-1:0] out_i,
    output logic signed [     WIPE_W-1:0] out_q
);

  localparam int unsigned PRODUCT_W = IN_CODE_W + NCO_TABLE_W;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } beat_t;

  logic [2*NCO_TABLE_W-1:0] table_word;

  beat_t stage1;
  beat_t stage2;
  beat_t stage3;
  beat_t stage4;
  beat_t stage5;
  logic [1:0] lane1;
  logic [1:0] lane2;
  logic signed [NCO_TABLE_W-1:0] cos1;
  logic signed [NCO_TABLE_W-1:0] sin1;
  logic signed [NCO_TABLE_W-1:0] cos2;
  logic signed [NCO_TABLE_W-1:0] sin2;
  logic signed [NCO_TABLE_W-1:0] cos3;
  logic signed [NCO_TABLE_W-1:0] sin3;
  logic [SNAP_WORD_W-1:0] word_hold;
  logic [SNAP_SAMPLE_W-1:0] sample2;
  logic signed [IN_CODE_W-1:0] sample_i3;
  logic signed [IN_CODE_W-1:0] sample_q3;
  logic signed [PRODUCT_W-1:0] i_cos4;
  logic signed [PRODUCT_W-1:0] q_sin4;
  logic signed [PRODUCT_W-1:0] q_cos4;
  logic signed [PRODUCT_W-1:0] i_sin4;

  // Look up the rotation, {cos, sin} of the sector centre
  always_comb begin
    unique case (beat_index)
      0: table_word = {8'h7F, 8'h06};
      1: table_word = {8'h7E, 8'h13};
      2: table_word = {8'h7B, 8'h1F};
      3: table_word = {8'h78, 8'h2B};
      4: table_word = {8'h73, 8'h36};
      5: table_word = {8'h6D, 8'h41};
      6: table_word = {8'h66, 8'h4C};
      7: table_word = {8'h5E, 8'h55};
      8: table_word = {8'h55, 8'h5E};
      9: table_word = {8'h4C, 8'h66};
      10: table_word = {8'h41, 8'h6D};
      11: table_word = {8'h36, 8'h73};
      12: table_word = {8'h2B, 8'h78};
      13: table_word = {8'h1F, 8'h7B};
      14: table_word = {8'h13, 8'h7E};
      15: table_word = {8'h06, 8'h7F};
      16: table_word = {8'hFA, 8'h7F};
      17: table_word = {8'hED, 8'h7E};
      18: table_word = {8'hE1, 8'h7B};
      19: table_word = {8'hD5, 8'h78};
      20: table_word = {8'hCA, 8'h73};
      21: table_word = {8'hBF, 8'h6D};
      22: table_word = {8'hB4, 8'h66};
      23: table_word = {8'hAB, 8'h5E};
      24: table_word = {8'hA2, 8'h55};
      25: table_word = {8'h9A, 8'h4C};
      26: table_word = {8'h93, 8'h41};
      27: table_word = {8'h8D, 8'h36};
      28: table_word = {8'h88, 8'h2B};
      29: table_word = {8'h85, 8'h1F};
      30: table_word = {8'h82, 8'h13};
      31: table_word = {8'h81, 8'h06};
      32: table_word = {8'h81, 8'hFA};
      33: table_word = {8'h82, 8'hED};
      34: table_word = {8'h85, 8'hE1};
      35: table_word = {8'h88, 8'hD5};
      36: table_word = {8'h8D, 8'hCA};
      37: table_word = {8'h93, 8'hBF};
      38: table_word = {8'h9A, 8'hB4};
      39: table_word = {8'hA2, 8'hAB};
      40: table_word = {8'hAB, 8'hA2};
      41: table_word = {8'hB4, 8'h9A};
      42: table_word = {8'hBF, 8'h93};
      43: table_word = {8'hCA, 8'h8D};
      44: table_word = {8'hD5, 8'h88};
      45: table_word = {8'hE1, 8'h85};
      46: table_word = {8'hED, 8'h82};
      47: table_word = {8'hFA, 8'h81};
      48: table_word = {8'h06, 8'h81};
      49: table_word = {8'h13, 8'h82};
      50: table_word = {8'h1F, 8'h85};
      51: table_word = {8'h2B, 8'h88};
      52: table_word = {8'h36, 8'h8D};
      53: table_word = {8'h41, 8'h93};
      54: table_word = {8'h4C, 8'h9A};
      55: table_word = {8'h55, 8'hA2};
      56: table_word = {8'h5E, 8'hAB};
      57: table_word = {8'h66, 8'hB4};
      58: table_word = {8'h6D, 8'hBF};
      59: table_word = {8'h73, 8'hCA};
      60: table_word = {8'h78, 8'hD5};
      61: table_word = {8'h7B, 8'hE1};
      62: table_word = {8'h7E, 8'hED};
      63: table_word = {8'h7F, 8'hFA};
      default: table_word = '0;
    endcase
  end

  // Move beat flags along the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1 <= '0;
      stage2 <= '0;
      stage3 <= '0;
      stage4 <= '0;
      stage5 <= '0;
    end else begin
      stage1 <= '{valid: beat_valid, first: beat_first, last: beat_last};
      stage2 <= stage1;
      stage3 <= stage2;
      stage4 <= stage3;
      stage5 <= stage4;
    end
  end

  // Register the table output
  always_ff @(posedge clk) begin
    lane1 <= beat_lane;
    cos1  <= table_word[2*NCO_TABLE_W-1:NCO_TABLE_W];
    sin1  <= table_word[NCO_TABLE_W-1:0];
    lane2 <= lane1;
    cos2  <= cos1;
    sin2  <= sin1;
  end

  // Pick the sample out of the snapshot word, which arrives with lane 0
  always_comb begin
    if (lane2 == 2'd0) begin
      sample2 = snap_data[SNAP_SAMPLE_W-1:0];
    end else begin
      sample2 = word_hold[lane2*SNAP_SAMPLE_W+:SNAP_SAMPLE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (stage2.valid && lane2 == 2'd0) begin
      word_hold <= snap_data;
    end
    sample_i3 <= sample2[IN_CODE_W-1:0];
    sample_q3 <= sample2[SNAP_SAMPLE_W-1:IN_CODE_W];
    cos3      <= cos2;
    sin3      <= sin2;
  end

  // Multiply by the rotation
  always_ff @(posedge clk) begin
    i_cos4 <= PRODUCT_W'(sample_i3) * PRODUCT_W'(cos3);
    q_sin4 <= PRODUCT_W'(sample_q3) * PRODUCT_W'(sin3);
    q_cos4 <= PRODUCT_W'(sample_q3) * PRODUCT_W'(cos3);
    i_sin4 <= PRODUCT_W'(sample_i3) * PRODUCT_W'(sin3);
  end

  // Add the products
  always_ff @(posedge clk) begin
    out_i <= WIPE_W'(i_cos4 + q_sin4);
    out_q <= WIPE_W'(q_cos4 - i_sin4);
  end

  assign out_valid = stage5.valid;
  assign out_first = stage5.first;
  assign out_last  = stage5.last;

endmodule
