// PCF energy test and side-peak watchdog

module spt_mon_pcf
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter bit VEVL_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // Request of a dump, with its settings
    input logic                     req_valid,
    input logic [    CHANNEL_W-1:0] req_channel,
    input logic                     req_first,
    input logic [        MAG_W-1:0] req_energy_early,
    input logic [        MAG_W-1:0] req_energy_late,
    input logic [        MAG_W-1:0] req_side_early,
    input logic [        MAG_W-1:0] req_side_late,
    input logic [NOISE_FLOOR_W-1:0] req_floor,
    input logic [              3:0] req_avg_shift,
    input logic [              7:0] req_lock_on,
    input logic [              7:0] req_lock_off,
    input logic [              7:0] req_settle,
    input logic [              7:0] req_energy_thr,
    input logic [              7:0] req_wd_thr,
    input logic [              7:0] req_wd_limit,

    // Recovery running before the dump, which holds both tests
    input logic recovering_2,

    // Dump skipped after the second return step, which seeds the averages and restarts settling
    input logic returning_4,

    // Prompt power average of the same dump, in stage 8
    input logic [2*MAG_W-1:0] power_avg_8,

    // Energy in stage 5, the test results in stage 13
    output logic [ENERGY_W-1:0] energy_5,
    output logic                energy_clean_13,
    output logic                energy_trip_13,
    output logic                side_clean_13,
    output logic                side_trip_13,
    output logic                settling_13
);

  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned SIDE_W = VEVL_ENABLE ? SQUARE_W : 1;
  localparam int unsigned DIFF_W = ENERGY_W + 1;
  localparam int unsigned SIDE_DIFF_W = SQUARE_W + 1;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned POWER_PART_W = 15;
  localparam int unsigned NUM_PARTS = SQUARE_W / POWER_PART_W;
  localparam int unsigned PRODUCT_PART_W = POWER_PART_W + FACTOR_W;
  localparam int unsigned GAP_W = 2 * POWER_PART_W - PRODUCT_PART_W;
  localparam int unsigned THR_W = 72;
  localparam int unsigned CMP_SPLIT = 36;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned LAST = 13;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Thresholds: ENERGY_THR pp, 5 ENERGY_THR pp, WD_THR pp and 3 WD_THR pp + 3
  localparam int unsigned NUM_THR = 4;
  localparam int unsigned THR_ENERGY = 0;
  localparam int unsigned THR_ENERGY_GOOD = 1;
  localparam int unsigned THR_SIDE = 2;
  localparam int unsigned THR_SIDE_GOOD = 3;

  // Products: ENERGY_THR pp and WD_THR pp, from which the good edges are summed
  localparam int unsigned NUM_PRODUCTS = 2;
  localparam int unsigned PRODUCT_ENERGY = 0;
  localparam int unsigned PRODUCT_SIDE = 1;

  typedef struct packed {
    logic [COUNT_W-1:0] pass_count;
    logic [COUNT_W-1:0] fail_count;
    logic               clean;
  } test_t;

  typedef struct packed {
    logic [ENERGY_W-1:0] energy_avg;
    logic [SIDE_W-1:0]   early_avg;
    logic [SIDE_W-1:0]   late_avg;
    logic [COUNT_W-1:0]  settle;
    test_t               energy_test;
    test_t               side_test;
  } pcf_state_t;

  // Split comparison of two threshold-wide values
  typedef struct packed {
    logic above_high;
    logic equal_high;
    logic above_low;
  } compare_t;

  function automatic compare_t compare_split(input logic [THR_W-1:0] a, input logic [THR_W-1:0] b);
    return
    '{
        above_high: a[THR_W-1:CMP_SPLIT] > b[THR_W-1:CMP_SPLIT],
        equal_high: a[THR_W-1:CMP_SPLIT] == b[THR_W-1:CMP_SPLIT],
        above_low: a[CMP_SPLIT-1:0] > b[CMP_SPLIT-1:0]
    }
    ;
  endfunction

  // Carry-save sum of four threshold-wide values, so that one adder takes them as two
  function automatic logic [1:0][THR_W-1:0] compress(input logic [3:0][THR_W-1:0] x);
    logic [THR_W-1:0] sum_first;
    logic [THR_W-1:0] carry_first;
    sum_first   = x[0] ^ x[1] ^ x[2];
    carry_first = ((x[0] & x[1]) | (x[0] & x[2]) | (x[1] & x[2])) << 1;
    compress[0] = sum_first ^ carry_first ^ x[3];
    compress[1] = ((sum_first & carry_first) | (sum_first & x[3]) | (carry_first & x[3])) << 1;
  endfunction

  function automatic logic above(input compare_t c);
    return c.above_high || (c.equal_high && c.above_low);
  endfunction

  // Count one dump of a test. A settling test keeps its fail count at 0.
  function automatic test_t test_step(input test_t old, input logic bad, input logic good,
                                      input logic settling, input logic [COUNT_W-1:0] lock_on);
    test_t next;
    next = old;
    if (bad) begin
      next.pass_count = '0;
      next.clean = 1'b0;
      if (settling) begin
        next.fail_count = '0;
      end else if (old.fail_count != COUNT_MAX) begin
        next.fail_count = old.fail_count + 1'b1;
      end
    end else if (good) begin
      next.fail_count = '0;
      next.pass_count = (old.pass_count == COUNT_MAX) ? old.pass_count : old.pass_count + 1'b1;
      if (next.pass_count >= lock_on) begin
        next.clean = 1'b1;
      end
    end else begin
      next.pass_count = '0;
    end
    return next;
  endfunction

  logic                             valid_q        [      1:LAST];
  logic        [        ADDR_W-1:0] channel_q      [      1:LAST];
  logic                             first_q        [         1:4];
  logic        [ NOISE_FLOOR_W-1:0] floor_q        [         1:3];
  logic        [               3:0] avg_shift_q    [         1:7];
  logic        [               7:0] lock_on_q      [        1:12];
  logic        [               7:0] lock_off_q     [        1:12];
  logic        [               7:0] wd_limit_q     [        1:12];
  logic        [               7:0] settle_cfg_q   [         1:4];
  logic        [      FACTOR_W-1:0] factor_q       [         1:8] [NUM_PRODUCTS];
  logic                             recovering_q   [        3:12];
  logic                             returning_q    [        5:12];
  pcf_state_t                       ram_rdata;
  pcf_state_t                       ram_wdata;

  // Squares and the state before the dump
  logic        [      SQUARE_W-1:0] square_early_3;
  logic        [      SQUARE_W-1:0] square_late_3;
  logic        [      SQUARE_W-1:0] side_early_3;
  logic        [      SQUARE_W-1:0] side_late_3;
  logic        [      SQUARE_W-1:0] side_early_4;
  logic        [      SQUARE_W-1:0] side_late_4;
  pcf_state_t                       old_q          [        4:12];
  logic        [       COUNT_W-1:0] settle_q       [        5:12];
  logic                             settling_q     [        5:12];

  // Averages
  logic signed [        DIFF_W-1:0] energy_diff_7;
  logic        [      ENERGY_W-1:0] avg_base_8;
  logic        [      ENERGY_W-1:0] avg_add_8;
  logic        [      ENERGY_W-1:0] energy_avg_10;
  logic        [      ENERGY_W-1:0] energy_avg_q   [       11:12];
  logic signed [   SIDE_DIFF_W-1:0] early_diff_6;
  logic signed [   SIDE_DIFF_W-1:0] late_diff_6;
  logic        [      SQUARE_W-1:0] early_base_7;
  logic        [      SQUARE_W-1:0] early_add_7;
  logic        [      SQUARE_W-1:0] late_base_7;
  logic        [      SQUARE_W-1:0] late_add_7;
  logic        [      SQUARE_W-1:0] early_avg_9;
  logic        [      SQUARE_W-1:0] late_avg_9;
  logic        [      SQUARE_W-1:0] early_avg_q    [       10:12];
  logic        [      SQUARE_W-1:0] late_avg_q     [       10:12];
  logic        [      SQUARE_W-1:0] side_10;
  logic        [      SQUARE_W-1:0] side_11;
  logic        [      SQUARE_W-1:0] power_q        [        9:12];

  // Thresholds and the tests
  logic        [PRODUCT_PART_W-1:0] thr_part_9     [NUM_PRODUCTS] [   NUM_PARTS];
  logic        [         THR_W-1:0] product_low_9  [NUM_PRODUCTS];
  logic        [         THR_W-1:0] product_high_9 [NUM_PRODUCTS];
  logic        [         THR_W-1:0] thr_a_9        [     NUM_THR];
  logic        [         THR_W-1:0] thr_b_9        [     NUM_THR];
  logic        [         THR_W-1:0] thr_11         [     NUM_THR];
  compare_t                         energy_bad_12;
  compare_t                         energy_good_12;
  compare_t                         side_bad_12;
  compare_t                         side_good_12;
  logic                             energy_bad;
  logic                             energy_good;
  logic                             side_bad;
  logic                             side_good;
  pcf_state_t                       new_12;
  logic                             energy_trip;
  logic                             side_trip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAST; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[1] <= req_valid;
      for (int s = 2; s <= LAST; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // Carry the request fields
  always_ff @(posedge clk) begin
    channel_q[1]                <= ADDR_W'(req_channel);
    first_q[1]                  <= req_first;
    floor_q[1]                  <= req_floor;
    avg_shift_q[1]              <= req_avg_shift;
    lock_on_q[1]                <= req_lock_on;
    lock_off_q[1]               <= req_lock_off;
    wd_limit_q[1]               <= req_wd_limit;
    settle_cfg_q[1]             <= req_settle;
    factor_q[1][PRODUCT_ENERGY] <= req_energy_thr;
    factor_q[1][PRODUCT_SIDE]   <= req_wd_thr;
    for (int s = 2; s <= LAST; s++) begin
      channel_q[s] <= channel_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      first_q[s]      <= first_q[s-1];
      settle_cfg_q[s] <= settle_cfg_q[s-1];
    end
    for (int s = 2; s <= 3; s++) begin
      floor_q[s] <= floor_q[s-1];
    end
    for (int s = 2; s <= 7; s++) begin
      avg_shift_q[s] <= avg_shift_q[s-1];
    end
    for (int s = 2; s <= 12; s++) begin
      lock_on_q[s]  <= lock_on_q[s-1];
      lock_off_q[s] <= lock_off_q[s-1];
      wd_limit_q[s] <= wd_limit_q[s-1];
    end
    for (int s = 2; s <= 8; s++) begin
      factor_q[s] <= factor_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    recovering_q[3] <= recovering_2;
    returning_q[5]  <= returning_4;
    for (int s = 4; s <= 12; s++) begin
      recovering_q[s] <= recovering_q[s-1];
    end
    for (int s = 6; s <= 12; s++) begin
      returning_q[s] <= returning_q[s-1];
    end
  end

  // en = q_E^2 + q_L^2
  spt_lp_square #(
      .WIDTH(MAG_W)
  ) u_square_early (
      .clk   (clk),
      .x     (req_energy_early),
      .square(square_early_3)
  );

  spt_lp_square #(
      .WIDTH(MAG_W)
  ) u_square_late (
      .clk   (clk),
      .x     (req_energy_late),
      .square(square_late_3)
  );

  spt_lp_add #(
      .WIDTH(ENERGY_W)
  ) u_energy (
      .clk(clk),
      .a  (ENERGY_W'(square_early_3)),
      .b  (ENERGY_W'(square_late_3)),
      .sum(energy_5)
  );

  // |VE|^2 and |VL|^2, zero in a build without them
  if (VEVL_ENABLE) begin : g_side
    spt_lp_square #(
        .WIDTH(MAG_W)
    ) u_square_side_early (
        .clk   (clk),
        .x     (req_side_early),
        .square(side_early_3)
    );

    spt_lp_square #(
        .WIDTH(MAG_W)
    ) u_square_side_late (
        .clk   (clk),
        .x     (req_side_late),
        .square(side_late_3)
    );
  end else begin : g_no_side
    logic unused_side;
    assign unused_side  = ^{req_side_early, req_side_late};
    assign side_early_3 = '0;
    assign side_late_3  = '0;
  end

  // Take the state, or the seeds on the first dump of a session: ea from zero, ve and vl from nf
  always_ff @(posedge clk) begin
    if (first_q[3]) begin
      old_q[4] <= '{
          energy_avg: '0,
          early_avg: VEVL_ENABLE ? SIDE_W'(floor_q[3]) : '0,
          late_avg: VEVL_ENABLE ? SIDE_W'(floor_q[3]) : '0,
          default: '0
      };
    end else begin
      old_q[4] <= ram_rdata;
    end
    side_early_4 <= side_early_3;
    side_late_4  <= side_late_3;
    for (int s = 5; s <= 12; s++) begin
      old_q[s] <= old_q[s-1];
    end
  end

  // Settle count: loaded at a session start and at a return, held through a recovery, else
  // counted down to zero
  always_ff @(posedge clk) begin
    if (first_q[4] || returning_4) begin
      settle_q[5] <= settle_cfg_q[4];
    end else if (recovering_q[4] || (old_q[4].settle == '0)) begin
      settle_q[5] <= old_q[4].settle;
    end else begin
      settle_q[5] <= old_q[4].settle - 1'b1;
    end
    settling_q[5] <= (first_q[4] || returning_4) ? (settle_cfg_q[4] != '0)
                   : recovering_q[4] ? (old_q[4].settle != '0)
                   : (old_q[4].settle > COUNT_W'(1));
    for (int s = 6; s <= 12; s++) begin
      settle_q[s]   <= settle_q[s-1];
      settling_q[s] <= settling_q[s-1];
    end
  end

  // ea = ea + ((en - ea) >>> AVG_SHIFT)
  spt_lp_add #(
      .WIDTH   (DIFF_W),
      .SUBTRACT(1'b1)
  ) u_energy_diff (
      .clk(clk),
      .a  ({1'b0, energy_5}),
      .b  ({1'b0, old_q[5].energy_avg}),
      .sum(energy_diff_7)
  );

  always_ff @(posedge clk) begin
    avg_base_8 <= old_q[7].energy_avg;
    avg_add_8  <= ENERGY_W'(energy_diff_7 >>> avg_shift_q[7]);
  end

  spt_lp_add #(
      .WIDTH(ENERGY_W)
  ) u_energy_avg (
      .clk(clk),
      .a  (avg_base_8),
      .b  (avg_add_8),
      .sum(energy_avg_10)
  );

  always_ff @(posedge clk) begin
    energy_avg_q[11] <= energy_avg_10;
    energy_avg_q[12] <= energy_avg_q[11];
  end

  // ve = ve + ((|VE|^2 - ve) >>> AVG_SHIFT), and vl likewise
  spt_lp_add #(
      .WIDTH   (SIDE_DIFF_W),
      .SUBTRACT(1'b1)
  ) u_early_diff (
      .clk(clk),
      .a  ({1'b0, side_early_4}),
      .b  (SIDE_DIFF_W'(old_q[4].early_avg)),
      .sum(early_diff_6)
  );

  spt_lp_add #(
      .WIDTH   (SIDE_DIFF_W),
      .SUBTRACT(1'b1)
  ) u_late_diff (
      .clk(clk),
      .a  ({1'b0, side_late_4}),
      .b  (SIDE_DIFF_W'(old_q[4].late_avg)),
      .sum(late_diff_6)
  );

  always_ff @(posedge clk) begin
    early_base_7 <= SQUARE_W'(old_q[6].early_avg);
    early_add_7  <= SQUARE_W'(early_diff_6 >>> avg_shift_q[6]);
    late_base_7  <= SQUARE_W'(old_q[6].late_avg);
    late_add_7   <= SQUARE_W'(late_diff_6 >>> avg_shift_q[6]);
  end

  spt_lp_add #(
      .WIDTH(SQUARE_W)
  ) u_early_avg (
      .clk(clk),
      .a  (early_base_7),
      .b  (early_add_7),
      .sum(early_avg_9)
  );

  spt_lp_add #(
      .WIDTH(SQUARE_W)
  ) u_late_avg (
      .clk(clk),
      .a  (late_base_7),
      .b  (late_add_7),
      .sum(late_avg_9)
  );

  // s = max(ve, vl)
  always_ff @(posedge clk) begin
    side_10 <= (early_avg_9 > late_avg_9) ? early_avg_9 : late_avg_9;
    side_11 <= side_10;
    early_avg_q[10] <= early_avg_9;
    late_avg_q[10] <= late_avg_9;
    for (int s = 11; s <= 12; s++) begin
      early_avg_q[s] <= early_avg_q[s-1];
      late_avg_q[s]  <= late_avg_q[s-1];
    end
    power_q[9] <= power_avg_8;
    for (int s = 10; s <= 12; s++) begin
      power_q[s] <= power_q[s-1];
    end
  end

  // Threshold products in 15-bit parts of pp
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_PRODUCTS; k++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        thr_part_9[k][p] <= PRODUCT_PART_W'(factor_q[8][k])
                          * PRODUCT_PART_W'(power_avg_8[p*POWER_PART_W+:POWER_PART_W]);
      end
    end
  end

  for (genvar k = 0; k < NUM_PRODUCTS; k++) begin : g_product
    assign product_low_9[k] = THR_W'({thr_part_9[k][2], GAP_W'(0), thr_part_9[k][0]});
    assign product_high_9[k] = THR_W'({
      thr_part_9[k][3], GAP_W'(0), thr_part_9[k][1], POWER_PART_W'(0)
    });
  end

  // Sum the good edges as t + 4 t and t + 2 t + 3 in carry-save form. The factors 5 and 3
  // were once folded into an 11-bit factor, whose product missed the clock. The +3 rides in
  // the two low bits of the shifted high term, which are zero.
  assign thr_a_9[THR_ENERGY] = product_low_9[PRODUCT_ENERGY];
  assign thr_b_9[THR_ENERGY] = product_high_9[PRODUCT_ENERGY];
  assign thr_a_9[THR_SIDE] = product_low_9[PRODUCT_SIDE];
  assign thr_b_9[THR_SIDE] = product_high_9[PRODUCT_SIDE];
  assign {thr_b_9[THR_ENERGY_GOOD], thr_a_9[THR_ENERGY_GOOD]} = compress(
      {
        product_high_9[PRODUCT_ENERGY] << 2,
        product_low_9[PRODUCT_ENERGY] << 2,
        product_high_9[PRODUCT_ENERGY],
        product_low_9[PRODUCT_ENERGY]
      }
  );
  assign {thr_b_9[THR_SIDE_GOOD], thr_a_9[THR_SIDE_GOOD]} = compress(
      {
        (product_high_9[PRODUCT_SIDE] << 1) | THR_W'(3),
        product_low_9[PRODUCT_SIDE] << 1,
        product_high_9[PRODUCT_SIDE],
        product_low_9[PRODUCT_SIDE]
      }
  );

  for (genvar k = 0; k < NUM_THR; k++) begin : g_thr
    spt_lp_add #(
        .WIDTH(THR_W)
    ) u_thr (
        .clk(clk),
        .a  (thr_a_9[k]),
        .b  (thr_b_9[k]),
        .sum(thr_11[k])
    );
  end

  // Energy: bad when 16 ea < t, good when 16 ea >= t + (t >> 2), which is 64 ea + 3 >= 5 t.
  // Watchdog: bad when 16 s > t, good when 16 s <= t - (t >> 2), which is 64 s <= 3 t + 3.
  always_ff @(posedge clk) begin
    energy_bad_12 <= compare_split(thr_11[THR_ENERGY], THR_W'({energy_avg_q[11], 4'b0}));
    energy_good_12 <= compare_split(thr_11[THR_ENERGY_GOOD], THR_W'({energy_avg_q[11], 6'b000011}));
    side_bad_12 <= compare_split(THR_W'({side_11, 4'b0}), thr_11[THR_SIDE]);
    side_good_12 <= compare_split(THR_W'({side_11, 6'b0}), thr_11[THR_SIDE_GOOD]);
  end

  assign energy_bad  = above(energy_bad_12);
  assign energy_good = !above(energy_good_12);
  assign side_bad    = above(side_bad_12);
  assign side_good   = !above(side_good_12);

  // Count the dump, hold through a recovery, or seed at the return
  always_comb begin
    new_12 = old_q[12];
    new_12.settle = settle_q[12];
    energy_trip = 1'b0;
    side_trip = 1'b0;
    if (returning_q[12]) begin
      new_12.energy_avg  = '0;
      new_12.early_avg   = VEVL_ENABLE ? SIDE_W'(power_q[12]) : '0;
      new_12.late_avg    = VEVL_ENABLE ? SIDE_W'(power_q[12]) : '0;
      new_12.energy_test = '0;
      new_12.side_test   = '0;
    end else if (!recovering_q[12]) begin
      new_12.energy_avg = energy_avg_q[12];
      new_12.early_avg = SIDE_W'(early_avg_q[12]);
      new_12.late_avg = SIDE_W'(late_avg_q[12]);
      new_12.energy_test =
          test_step(old_q[12].energy_test, energy_bad, energy_good, settling_q[12], lock_on_q[12]);
      new_12.side_test =
          test_step(old_q[12].side_test, side_bad, side_good, settling_q[12], lock_on_q[12]);
      energy_trip = (old_q[12].energy_test.fail_count < lock_off_q[12])
                 && (new_12.energy_test.fail_count >= lock_off_q[12]);
      side_trip = (old_q[12].side_test.fail_count < wd_limit_q[12])
               && (new_12.side_test.fail_count >= wd_limit_q[12]);
    end
  end

  always_ff @(posedge clk) begin
    ram_wdata       <= new_12;
    energy_clean_13 <= new_12.energy_test.clean && !settling_q[12];
    side_clean_13   <= new_12.side_test.clean && !settling_q[12];
    energy_trip_13  <= energy_trip;
    side_trip_13    <= side_trip;
    settling_13     <= settling_q[12];
  end

  spt_ram_sp #(
      .WIDTH($bits(pcf_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .en   (valid_q[2] || valid_q[LAST]),
      .we   (valid_q[LAST]),
      .addr (valid_q[LAST] ? channel_q[LAST] : channel_q[2]),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
