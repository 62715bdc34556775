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
    input logic                 req_valid,
    input logic [CHANNEL_W-1:0] req_channel,
    input logic                 req_first,
    input logic [    MAG_W-1:0] req_mag,
    input logic [    MAG_W-1:0] req_energy_early,
    input logic [    MAG_W-1:0] req_energy_late,
    input logic [    MAG_W-1:0] req_side,
    input logic [          3:0] req_avg_shift,
    input logic [          7:0] req_lock_on,
    input logic [          7:0] req_lock_off,
    input logic [          7:0] req_energy_thr,
    input logic [          7:0] req_wd_thr,
    input logic [          7:0] req_wd_limit,

    // Recovery running before the dump, which holds the watchdog at zero
    input logic recovering_2,

    // Dump skipped after the second return step, after which the energy test starts tripped
    input logic returning_12,

    // Prompt power average of the same dump, in stage 8
    input logic [2*MAG_W-1:0] power_avg_8,

    // Energy in stage 5, the test results in stage 13
    output logic [ENERGY_W-1:0] energy_5,
    output logic                energy_clean_13,
    output logic                energy_trip_13,
    output logic                side_clean_13,
    output logic                side_trip_13
);

  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned DIFF_W = ENERGY_W + 1;
  localparam int unsigned HALF_MAG_W = MAG_W / 2;
  localparam int unsigned THR_PART_W = HALF_MAG_W + 8;
  localparam int unsigned SIDE_THR_W = MAG_W + 8;
  localparam int unsigned POWER_PART_W = 15;
  localparam int unsigned PRODUCT_PART_W = POWER_PART_W + 8;
  localparam int unsigned ENERGY_THR_W = SQUARE_W + 8;
  localparam int unsigned SCALED_W = ENERGY_W + 4;
  localparam int unsigned LOW_CMP_W = 34;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned LAST = 13;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [ENERGY_W-1:0] energy_avg;
    logic [COUNT_W-1:0]  pass_count;
    logic [COUNT_W-1:0]  fail_count;
    logic                tripped;
    logic [COUNT_W-1:0]  side_count;
  } pcf_state_t;

  localparam pcf_state_t STATE_FIRST = '{tripped: 1'b1, default: '0};

  logic                             valid_q         [ 1:LAST];
  logic        [        ADDR_W-1:0] channel_q       [ 1:LAST];
  logic                             first_q         [    1:3];
  logic        [               3:0] avg_shift_q     [    1:7];
  logic        [               7:0] lock_on_q       [   1:12];
  logic        [               7:0] lock_off_q      [   1:12];
  logic        [               7:0] energy_thr_q    [    1:8];
  logic        [               7:0] wd_limit_q      [    1:4];
  pcf_state_t                       ram_rdata;
  pcf_state_t                       ram_wdata;

  // Watchdog
  logic        [    THR_PART_W-1:0] side_thr_low_1;
  logic        [    THR_PART_W-1:0] side_thr_high_1;
  logic        [         MAG_W-1:0] side_q          [    1:2];
  logic        [    SIDE_THR_W-1:0] side_thr_2;
  logic                             side_high_3;
  logic                             side_clear_3;
  logic                             side_hold_3;
  logic                             side_high_4;
  logic        [       COUNT_W-1:0] side_count_4;
  logic        [       COUNT_W-1:0] side_next;
  logic        [       COUNT_W-1:0] side_count_q    [ 5:LAST];
  logic                             side_clean_q    [ 5:LAST];
  logic                             side_trip_q     [ 5:LAST];

  // Energy and its average
  logic        [      SQUARE_W-1:0] square_early_3;
  logic        [      SQUARE_W-1:0] square_late_3;
  pcf_state_t                       old_q           [   4:12];
  logic signed [        DIFF_W-1:0] energy_diff_7;
  logic        [      ENERGY_W-1:0] avg_base_8;
  logic        [      ENERGY_W-1:0] avg_add_8;
  logic        [      ENERGY_W-1:0] energy_avg_10;
  logic        [      ENERGY_W-1:0] energy_avg_q    [11:LAST];

  // Energy threshold and the test
  logic        [PRODUCT_PART_W-1:0] thr_part_9      [      4];
  logic        [  ENERGY_THR_W-1:0] energy_thr_11;
  logic        [      SCALED_W-1:0] scaled_11;
  logic                             above_high_12;
  logic                             equal_high_12;
  logic                             above_low_12;
  logic                             pass_12;
  pcf_state_t                       new_13;
  lock_count_t                      energy_count;
  logic                             clean_13;
  logic                             trip_13;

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
    channel_q[1]    <= ADDR_W'(req_channel);
    first_q[1]      <= req_first;
    avg_shift_q[1]  <= req_avg_shift;
    lock_on_q[1]    <= req_lock_on;
    lock_off_q[1]   <= req_lock_off;
    energy_thr_q[1] <= req_energy_thr;
    wd_limit_q[1]   <= req_wd_limit;
    for (int s = 2; s <= LAST; s++) begin
      channel_q[s] <= channel_q[s-1];
    end
    for (int s = 2; s <= 8; s++) begin
      energy_thr_q[s] <= energy_thr_q[s-1];
    end
    for (int s = 2; s <= 3; s++) begin
      first_q[s] <= first_q[s-1];
    end
    for (int s = 2; s <= 7; s++) begin
      avg_shift_q[s] <= avg_shift_q[s-1];
    end
    for (int s = 2; s <= 12; s++) begin
      lock_on_q[s]  <= lock_on_q[s-1];
      lock_off_q[s] <= lock_off_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      wd_limit_q[s] <= wd_limit_q[s-1];
    end
  end

  // Side-high when 16 max(|VE|, |VL|) > WD_THR |P|
  always_ff @(posedge clk) begin
    side_thr_low_1 <= THR_PART_W'(req_wd_thr) * THR_PART_W'(req_mag[HALF_MAG_W-1:0]);
    side_thr_high_1 <= THR_PART_W'(req_wd_thr) * THR_PART_W'(req_mag[MAG_W-1:HALF_MAG_W]);
    side_q[1] <= req_side;
    side_q[2] <= side_q[1];
    side_thr_2 <= {
      THR_PART_W'(side_thr_high_1) + THR_PART_W'(side_thr_low_1[THR_PART_W-1:HALF_MAG_W]),
      side_thr_low_1[HALF_MAG_W-1:0]
    };
    side_high_3 <= VEVL_ENABLE && ((SIDE_THR_W'(side_q[2]) << 4) > side_thr_2);
    side_high_4 <= side_high_3 && !side_hold_3;
  end

  // Start from zero on the first dump of a session and hold at zero through a recovery
  always_ff @(posedge clk) begin
    side_clear_3 <= first_q[2] || recovering_2;
    side_hold_3  <= recovering_2;
  end

  // Count side-high dumps up, others down to zero
  always_comb begin
    if (side_high_4) begin
      side_next = (side_count_4 == COUNT_MAX) ? side_count_4 : side_count_4 + 1'b1;
    end else if (side_count_4 != '0) begin
      side_next = side_count_4 - 1'b1;
    end else begin
      side_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    side_count_q[5] <= side_next;
    side_clean_q[5] <= side_next == '0;
    side_trip_q[5]  <= (side_count_4 < wd_limit_q[4]) && (side_next >= wd_limit_q[4]);
    for (int s = 6; s <= LAST; s++) begin
      side_count_q[s] <= side_count_q[s-1];
      side_clean_q[s] <= side_clean_q[s-1];
      side_trip_q[s]  <= side_trip_q[s-1];
    end
  end

  // pe = q_E^2 + q_L^2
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

  // Take the state, or a tripped test from nothing on the first dump of a session
  always_ff @(posedge clk) begin
    old_q[4]     <= first_q[3] ? STATE_FIRST : ram_rdata;
    side_count_4 <= side_clear_3 ? '0 : ram_rdata.side_count;
    for (int s = 5; s <= 12; s++) begin
      old_q[s] <= old_q[s-1];
    end
  end

  // pa = pa + ((pe - pa) >>> AVG_SHIFT), from zero on the first dump, whose old state reads zero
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
    for (int s = 12; s <= LAST; s++) begin
      energy_avg_q[s] <= energy_avg_q[s-1];
    end
  end

  // ENERGY_THR pp in four 8 x 15 parts
  always_ff @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      thr_part_9[p] <= PRODUCT_PART_W'(energy_thr_q[8])
                     * PRODUCT_PART_W'(power_avg_8[p*POWER_PART_W+:POWER_PART_W]);
    end
  end

  spt_lp_add #(
      .WIDTH(ENERGY_THR_W)
  ) u_energy_thr (
      .clk(clk),
      .a  (ENERGY_THR_W'({thr_part_9[2], 7'b0, thr_part_9[0]})),
      .b  ({thr_part_9[3], 7'b0, thr_part_9[1], 15'b0}),
      .sum(energy_thr_11)
  );

  // Pass when 16 pa >= ENERGY_THR pp, compared in two parts
  assign scaled_11 = {energy_avg_q[11], 4'b0};

  always_ff @(posedge clk) begin
    above_high_12 <= ENERGY_THR_W'(scaled_11) >> LOW_CMP_W > energy_thr_11 >> LOW_CMP_W;
    equal_high_12 <= (ENERGY_THR_W'(scaled_11) >> LOW_CMP_W) == (energy_thr_11 >> LOW_CMP_W);
    above_low_12  <= scaled_11[LOW_CMP_W-1:0] >= energy_thr_11[LOW_CMP_W-1:0];
  end

  assign pass_12 = above_high_12 || (equal_high_12 && above_low_12);

  // Count passing and failing dumps like code lock
  always_comb begin
    new_13 = old_q[12];
    new_13.energy_avg = energy_avg_q[12];
    new_13.side_count = side_count_q[12];
    energy_count = lock_step(
      '{old_q[12].pass_count, old_q[12].fail_count, !old_q[12].tripped},
      pass_12,
      lock_on_q[12],
      lock_off_q[12]
    );
    new_13.pass_count = energy_count.present;
    new_13.fail_count = energy_count.absent;
    new_13.tripped = !energy_count.lock;
    // The return dump leaves the test tripped with no counts, and is judged that way
    if (returning_12) begin
      new_13.pass_count = '0;
      new_13.fail_count = '0;
      new_13.tripped    = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ram_wdata <= new_13;
    clean_13  <= !new_13.tripped && pass_12;
    trip_13   <= (old_q[12].fail_count < lock_off_q[12]) && (new_13.fail_count >= lock_off_q[12]);
  end

  assign energy_clean_13 = clean_13;
  assign energy_trip_13  = trip_13;
  assign side_clean_13   = side_clean_q[LAST];
  assign side_trip_13    = side_trip_q[LAST];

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
