// Lock monitor

module spt_mon
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned TAG_W = 2,
    parameter bit VEVL_ENABLE = 1
) (
    input logic          clk,
    input logic          rst_n,
          spt_mon_if.mon mon
);

  localparam int unsigned POWER_SQ_W = 2 * MAG_W;
  localparam int unsigned DIFF_W = POWER_SQ_W + 1;
  localparam int unsigned FLOOR_W = NOISE_FLOOR_W;
  localparam int unsigned THR_W = FLOOR_W + 8;
  localparam int unsigned THR_HIGH_W = FLOOR_W - 32 + 8;
  localparam int unsigned PLI_W = 24;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned Q_W = 16;
  localparam int unsigned CN0_SUM_W = Q_W + 11;
  localparam int unsigned CN0_WIDE_W = CN0_SUM_W - 8;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned SAMPLE_RATE = 38_400_000;
  localparam int unsigned CN0_SCALE = 771;

  // Pipeline stages: state read, marker answer, write-back and dump answer
  localparam int unsigned READ_STAGE = 2;
  localparam int unsigned MARKER_STAGE = 4;
  localparam int unsigned WRITE_STAGE = 14;
  localparam int unsigned LAST = 15;

  typedef struct packed {
    logic [COUNT_W-1:0] code_present;
    logic [COUNT_W-1:0] code_absent;
    logic               code_lock;
    logic [COUNT_W-1:0] carrier_present;
    logic [COUNT_W-1:0] carrier_absent;
    logic               carrier_lock;
  } lock_state_t;

  typedef struct packed {
    logic [POWER_SQ_W-1:0] power;
    logic [PLI_W-1:0]      pli;
    lock_state_t           locks;
    logic [CN0_W-1:0]      cn0;
    logic                  sat;
    logic                  reported;
    logic                  side_peak;
    logic signed [ANGLE_W-1:0] slip_avg;
    logic                      carrier_armed;
  } mon_state_t;

  // Log code L(x) = 256 e + f, e the leading one position and f the eight bits below it
  function automatic logic [LOG_W-1:0] log_code(input logic [63:0] x);
    logic [5:0] lead;
    logic [7:0] below;
    lead = '0;
    for (int i = 0; i < 64; i++) begin
      if (x[i]) begin
        lead = 6'(i);
      end
    end
    below = 8'({x, 8'b0} >> lead);
    return {lead, below};
  endfunction


  localparam logic [LOG_W-1:0] LOG_RATE = log_code(64'(SAMPLE_RATE));

  logic                           valid_q              [          LAST];
  mon_state_t                     ram_rdata;
  mon_state_t                     ram_wdata;
  logic                           ram_we;
  logic                           ram_read;
  logic        [      ADDR_W-1:0] ram_addr;
  logic                           marker_write;
  logic                           dump_write;
  logic                           dump_answer;

  // Request fields carried along, indexed by stage
  logic                           marker_q             [1:MARKER_STAGE];
  logic        [       TAG_W-1:0] tag_q                [        1:LAST];
  logic        [      ADDR_W-1:0] channel_q            [        1:LAST];
  logic                           first_q              [           1:5];
  logic                           boc_q                [          1:13];
  logic                           sat_q                [           1:4];
  logic        [             7:0] sig_thr_q            [           1:8];
  logic        [             3:0] avg_shift_q          [           1:5];
  logic        [             7:0] lock_on_q            [          1:13];
  logic        [             7:0] lock_off_q           [          1:13];
  logic        [            15:0] pli_thr_q            [           1:5];
  logic        [             7:0] slip_thr_q           [           1:5];
  logic        [             3:0] slip_shift_q         [           1:4];
  logic signed [     ANGLE_W-1:0] phase_error_q        [           1:3];
  logic        [             7:0] cn0_floor_q          [          1:13];
  logic signed [       CN0_W-1:0] cn0_offset_q         [          1:12];

  // Power, noise-floor and phase inputs
  logic        [       ANGLE_W:0] error_abs_1;
  logic        [     NSAMP_W-1:0] nsamp_1;
  logic        [       PLI_W-1:0] pli_in_q             [           2:4];
  logic        [       LOG_W-1:0] log_nsamp_2;
  logic signed [         LOG_W:0] log_rate_q           [          3:11];
  logic        [  POWER_SQ_W-1:0] power_3;
  logic        [  POWER_SQ_W-1:0] power_q              [           4:5];
  logic        [     FLOOR_W-1:0] floor_q              [           1:8];
  logic        [     FLOOR_W-1:0] floor_8;
  logic signed [      DIFF_W-1:0] first_diff_5;

  // Cycle slips, sine-BOC tests and recovery
  logic signed [       ANGLE_W:0] slip_diff_4;
  logic signed [     ANGLE_W-1:0] slip_old_4;
  logic signed [     ANGLE_W-1:0] slip_avg_q           [          5:13];
  logic        [       ANGLE_W:0] slip_abs_5;
  logic                           slip_dump_q          [          6:15];
  logic        [NUM_CHANNELS-1:0] slip_q;
  logic                           carrier_armed_q      [          4:13];
  logic                           carrier_armed_next;
  logic                           settling_13;
  logic                           floor_ok_13;
  logic                           rec_returning_4;
  logic                           reseed_5;
  logic                           reseed_4;
  logic                           lock_before_q        [          5:13];
  logic                           present_13;
  logic        [    ENERGY_W-1:0] energy_5;
  logic                           energy_clean_13;
  logic                           energy_trip_13;
  logic                           side_clean_13;
  logic                           side_trip_13;
  logic                           clean_13;
  logic                           reported_13;
  logic                           clean_lock_13;
  logic                           rec_recovering_2;
  logic                           rec_recovering_13;
  logic                           rec_returning_12;
  logic                           rec_hold_15;
  logic signed [      STEP_W-1:0] rec_step_15;
  logic                           rec_recovery_15;
  logic                           rec_failed_15;
  logic        [             7:0] marker_kappa;
  logic                           marker_recovery;
  logic                           reported_15;
  logic                           reported_before_q    [          5:13];
  logic                           lock_rise_14;
  logic                           lock_rise_15;
  logic                           carrier_lock_15;
  logic        [       CN0_W-1:0] cn0_15;
  logic                           sat_15;
  logic                           side_peak_15;
  logic                           boc_14;
  logic                           boc_answer_15;

  // State and its updates
  lock_state_t                    locks_q              [          4:13];
  logic                           state_sat_q          [          4:13];
  logic        [       CN0_W-1:0] cn0_4;
  logic        [  POWER_SQ_W-1:0] pp_old_q             [           4:5];
  logic        [       PLI_W-1:0] pli_old_4;
  logic signed [         PLI_W:0] pli_diff_4;
  logic signed [      DIFF_W-1:0] power_diff_5;
  logic        [  POWER_SQ_W-1:0] pp_base_6;
  logic        [  POWER_SQ_W-1:0] pp_add_6;
  logic        [  POWER_SQ_W-1:0] pp_8;
  logic        [  POWER_SQ_W-1:0] pp_q                 [          9:13];
  logic        [       PLI_W-1:0] pli_q                [          5:13];
  logic                           phase_good_q         [          6:13];

  // Presence, C/N0
  logic        [            23:0] thr_low_9;
  logic        [            23:0] thr_mid_9;
  logic        [  THR_HIGH_W-1:0] thr_high_9;
  logic                           floor_zero_9;
  logic                           floor_zero_10;
  logic        [       LOG_W-1:0] log_floor_q          [          9:11];
  logic signed [      DIFF_W-1:0] signal_10;
  logic        [       THR_W-1:0] thr_11;
  logic                           cn0_valid_q          [         11:13];
  logic        [       LOG_W-1:0] log_signal_11;
  logic                           above_high_12;
  logic                           equal_high_12;
  logic                           above_low_12;
  logic signed [         Q_W-1:0] q_12;
  logic signed [   CN0_SUM_W-1:0] q_scaled_13;
  logic                           present;
  lock_count_t                    code_count_next;
  lock_count_t                    carrier_count_next;
  logic        [     COUNT_W-1:0] code_present_next;
  logic        [     COUNT_W-1:0] code_absent_next;
  logic                           code_lock_next;
  logic        [     COUNT_W-1:0] carrier_present_next;
  logic        [     COUNT_W-1:0] carrier_absent_next;
  logic                           carrier_lock_next;
  logic                           phase_ok;
  logic signed [  CN0_WIDE_W-1:0] cn0_wide;
  logic        [       CN0_W-1:0] cn0_next;
  mon_state_t                     state_14;
  logic                           reported_4;
  logic                           side_peak_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < LAST; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= mon.req_valid;
      for (int s = 1; s < LAST; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
      // Markers leave once answered
      valid_q[MARKER_STAGE] <= valid_q[MARKER_STAGE-1] && !marker_q[MARKER_STAGE];
    end
  end

  // Carry the request fields
  always_ff @(posedge clk) begin
    marker_q[1]     <= mon.req_marker;
    tag_q[1]        <= mon.req_tag;
    channel_q[1]    <= ADDR_W'(mon.req_channel);
    first_q[1]      <= mon.req_first;
    boc_q[1]        <= mon.req_boc;
    sat_q[1]        <= mon.req_sat;
    sig_thr_q[1]    <= mon.req_sig_thr;
    avg_shift_q[1]  <= mon.req_avg_shift;
    lock_on_q[1]    <= mon.req_lock_on;
    lock_off_q[1]   <= mon.req_lock_off;
    pli_thr_q[1]    <= mon.req_pli_thr;
    slip_thr_q[1]   <= mon.req_slip_thr;
    slip_shift_q[1] <= mon.req_slip_shift;
    phase_error_q[1] <= mon.req_phase_error;
    cn0_floor_q[1]  <= mon.req_boc_cfg.cn0_floor;
    for (int s = 2; s <= 5; s++) begin
      slip_thr_q[s] <= slip_thr_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      slip_shift_q[s] <= slip_shift_q[s-1];
    end
    for (int s = 2; s <= 3; s++) begin
      phase_error_q[s] <= phase_error_q[s-1];
    end
    for (int s = 2; s <= 13; s++) begin
      cn0_floor_q[s] <= cn0_floor_q[s-1];
    end
    cn0_offset_q[1] <= mon.req_cn0_offset;
    for (int s = 2; s <= MARKER_STAGE; s++) begin
      marker_q[s] <= marker_q[s-1];
    end
    for (int s = 2; s <= LAST; s++) begin
      tag_q[s]     <= tag_q[s-1];
      channel_q[s] <= channel_q[s-1];
    end
    for (int s = 2; s <= 13; s++) begin
      lock_on_q[s]  <= lock_on_q[s-1];
      lock_off_q[s] <= lock_off_q[s-1];
      boc_q[s]      <= boc_q[s-1];
    end
    for (int s = 2; s <= 8; s++) begin
      sig_thr_q[s] <= sig_thr_q[s-1];
    end
    for (int s = 2; s <= 5; s++) begin
      first_q[s]     <= first_q[s-1];
      avg_shift_q[s] <= avg_shift_q[s-1];
      pli_thr_q[s]   <= pli_thr_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      sat_q[s] <= sat_q[s-1];
    end
    for (int s = 2; s <= 12; s++) begin
      cn0_offset_q[s] <= cn0_offset_q[s-1];
    end
  end

  // Phase error magnitude
  always_ff @(posedge clk) begin
    error_abs_1   <= (mon.req_phase_error < 0) ? -(ANGLE_W + 1)'(mon.req_phase_error)
                                               : (ANGLE_W + 1)'(mon.req_phase_error);
    nsamp_1 <= mon.req_nsamp;
  end

  // pw = |P|^2
  spt_lp_square #(
      .WIDTH(MAG_W)
  ) u_power (
      .clk   (clk),
      .x     (mon.req_mag),
      .square(power_3)
  );

  // Read the armed bit, clear on the first dump of a session
  always_ff @(posedge clk) begin
    carrier_armed_q[4] <= !first_q[3] && ram_rdata.carrier_armed;
    for (int s = 5; s <= 13; s++) begin
      carrier_armed_q[s] <= carrier_armed_q[s-1];
    end
  end

  // sa = sa + ((pe - sa) >>> SLIP_SHIFT) after a dump with the channel armed before it, else 0.
  // The sum lies between sa and pe, so it is formed in the width of sa.
  always_ff @(posedge clk) begin
    slip_diff_4 <= (ANGLE_W + 1)'(phase_error_q[3]) - (ANGLE_W + 1)'(ram_rdata.slip_avg);
    slip_old_4  <= ram_rdata.slip_avg;
    if (first_q[4] || !carrier_armed_q[4]) begin
      slip_avg_q[5] <= '0;
    end else begin
      slip_avg_q[5] <= slip_old_4 + ANGLE_W'(slip_diff_4 >>> slip_shift_q[4]);
    end
    for (int s = 6; s <= 13; s++) begin
      slip_avg_q[s] <= slip_avg_q[s-1];
    end
  end

  // A dump slips when the channel was armed before it and |sa| >= SLIP_THR << 8 after it
  assign slip_abs_5 = slip_avg_q[5][ANGLE_W-1] ? -(ANGLE_W + 1)'(slip_avg_q[5])
                                               : (ANGLE_W + 1)'(slip_avg_q[5]);

  always_ff @(posedge clk) begin
    slip_dump_q[6] <= carrier_armed_q[5] && (slip_abs_5 >= {1'b0, slip_thr_q[5], 8'b0});
    for (int s = 7; s <= 15; s++) begin
      slip_dump_q[s] <= slip_dump_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    log_nsamp_2 <= log_code(64'(nsamp_1));
  end

  // Carry the noise floor, which comes with the request
  always_ff @(posedge clk) begin
    floor_q[1] <= mon.req_floor;
    for (int s = 2; s <= 8; s++) begin
      floor_q[s] <= floor_q[s-1];
    end
  end

  assign floor_8 = floor_q[8];

  always_ff @(posedge clk) begin
    power_q[4]  <= power_3;
    power_q[5]  <= power_q[4];
    pli_in_q[2] <= PLI_W'(error_abs_1) << 8;
    for (int s = 3; s <= 4; s++) begin
      pli_in_q[s] <= pli_in_q[s-1];
    end
    log_rate_q[3] <= $signed({1'b0, LOG_RATE}) - $signed({1'b0, log_nsamp_2});
    for (int s = 4; s <= 11; s++) begin
      log_rate_q[s] <= log_rate_q[s-1];
    end
  end

  // Read the state, or take zeros on the first dump of a session
  assign ram_read = valid_q[READ_STAGE-1];

  always_ff @(posedge clk) begin
    if (first_q[3]) begin
      locks_q[4]     <= '0;
      state_sat_q[4] <= 1'b0;
      cn0_4          <= '0;
      pp_old_q[4]    <= '0;
      pli_old_4      <= '0;
      reported_4     <= 1'b0;
      side_peak_4    <= 1'b0;
    end else begin
      locks_q[4]     <= ram_rdata.locks;
      state_sat_q[4] <= ram_rdata.sat;
      cn0_4          <= ram_rdata.cn0;
      pp_old_q[4]    <= ram_rdata.power;
      pli_old_4      <= ram_rdata.pli;
      reported_4     <= ram_rdata.reported;
      side_peak_4    <= ram_rdata.side_peak;
    end
    pli_diff_4  <= $signed({1'b0, pli_in_q[3]}) - $signed({1'b0, ram_rdata.pli});

    // Carry the stored state, adding this dump's saturation flag
    pp_old_q[5] <= pp_old_q[4];
    for (int s = 5; s <= 12; s++) begin
      locks_q[s] <= locks_q[s-1];
    end
    state_sat_q[5] <= state_sat_q[4] || sat_q[4];
    for (int s = 6; s <= 13; s++) begin
      state_sat_q[s] <= state_sat_q[s-1];
    end

    // Count code lock
    locks_q[13]              <= locks_q[12];
    locks_q[13].code_present <= code_present_next;
    locks_q[13].code_absent  <= code_absent_next;
    locks_q[13].code_lock    <= code_lock_next;
  end

  // pp = pp + ((pw - pp) >>> AVG_SHIFT), from the floor on the first dump and from pw at a reseed
  spt_lp_add #(
      .WIDTH   (DIFF_W),
      .SUBTRACT(1'b1)
  ) u_power_diff (
      .clk(clk),
      .a  ({1'b0, power_3}),
      .b  ({1'b0, ram_rdata.power}),
      .sum(power_diff_5)
  );

  // The first dump of a session starts the average from the floor
  spt_lp_add #(
      .WIDTH   (DIFF_W),
      .SUBTRACT(1'b1)
  ) u_first_diff (
      .clk(clk),
      .a  ({1'b0, power_3}),
      .b  (DIFF_W'(floor_q[3])),
      .sum(first_diff_5)
  );

  // Choose the operands a stage ahead, which keeps the fan-out of the seed choice off the adder
  always_ff @(posedge clk) begin
    reseed_5 <= reseed_4;
    if (first_q[5]) begin
      pp_base_6 <= POWER_SQ_W'(floor_q[5]);
      pp_add_6  <= POWER_SQ_W'(first_diff_5 >>> avg_shift_q[5]);
    end else if (reseed_5) begin
      pp_base_6 <= power_q[5];
      pp_add_6  <= '0;
    end else begin
      pp_base_6 <= pp_old_q[5];
      pp_add_6  <= POWER_SQ_W'(power_diff_5 >>> avg_shift_q[5]);
    end
  end

  spt_lp_add #(
      .WIDTH(POWER_SQ_W)
  ) u_pp (
      .clk(clk),
      .a  (pp_base_6),
      .b  (pp_add_6),
      .sum(pp_8)
  );

  // pli = pli + (((|pe| << 8) - pli) >>> AVG_SHIFT), or |pe| << 8 on the first dump
  always_ff @(posedge clk) begin
    pli_q[5] <= first_q[4] ? pli_in_q[4] : PLI_W'($signed(
        {1'b0, pli_old_4}
    ) + (pli_diff_4 >>> avg_shift_q[4]));
    phase_good_q[6] <= pli_q[5] < {pli_thr_q[5], 8'b0};
    for (int s = 6; s <= 13; s++) begin
      pli_q[s] <= pli_q[s-1];
    end
    for (int s = 7; s <= 13; s++) begin
      phase_good_q[s] <= phase_good_q[s-1];
    end
  end

  // The signal above the floor and the threshold products
  spt_lp_add #(
      .WIDTH   (DIFF_W),
      .SUBTRACT(1'b1)
  ) u_signal (
      .clk(clk),
      .a  ({1'b0, pp_8}),
      .b  (DIFF_W'(floor_8)),
      .sum(signal_10)
  );

  always_ff @(posedge clk) begin
    thr_low_9      <= sig_thr_q[8] * floor_8[15:0];
    thr_mid_9      <= sig_thr_q[8] * floor_8[31:16];
    thr_high_9     <= sig_thr_q[8] * floor_8[FLOOR_W-1:32];
    floor_zero_9   <= floor_8 == '0;
    floor_zero_10  <= floor_zero_9;
    log_floor_q[9] <= log_code(64'(floor_8));
    for (int s = 10; s <= 11; s++) begin
      log_floor_q[s] <= log_floor_q[s-1];
    end
    pp_q[9] <= pp_8;
    for (int s = 10; s <= 13; s++) begin
      pp_q[s] <= pp_q[s-1];
    end
  end

  spt_lp_add #(
      .WIDTH(THR_W)
  ) u_thr (
      .clk(clk),
      .a  ({thr_high_9, 8'b0, thr_low_9}),
      .b  (THR_W'(thr_mid_9) << 16),
      .sum(thr_11)
  );

  always_ff @(posedge clk) begin
    cn0_valid_q[11] <= (signal_10 > 0) && !floor_zero_10;
    log_signal_11   <= log_code(64'(signal_10[DIFF_W-2:0]));
    for (int s = 12; s <= 13; s++) begin
      cn0_valid_q[s] <= cn0_valid_q[s-1];
    end
  end

  // Compare 16 pp with the threshold in two halves, sum the logs
  always_ff @(posedge clk) begin
    above_high_12 <= {pp_q[11], 4'b0} >> 32 > 64'(thr_11) >> 32;
    equal_high_12 <= ({pp_q[11], 4'b0} >> 32) == (64'(thr_11) >> 32);
    above_low_12 <= {pp_q[11][27:0], 4'b0} > thr_11[31:0];
    q_12 <= Q_W'($signed(
        {1'b0, log_signal_11}
    ) - $signed(
        {1'b0, log_floor_q[11]}
    ) + log_rate_q[11]);
  end

  // Decide presence and count code lock
  assign present = above_high_12 || (equal_high_12 && above_low_12);

  always_comb begin
    code_count_next = lock_step(
      '{locks_q[12].code_present, locks_q[12].code_absent, locks_q[12].code_lock},
      present,
      lock_on_q[12],
      lock_off_q[12]
    );
    // The presence counts ran on through the sweep, so restart them at the new offset
    if (rec_returning_12) begin
      code_count_next = '0;
    end
  end

  assign code_present_next = code_count_next.present;
  assign code_absent_next  = code_count_next.absent;
  assign code_lock_next    = code_count_next.lock;

  always_ff @(posedge clk) begin
    q_scaled_13 <= q_12 * $signed(11'(CN0_SCALE)) + (CN0_SUM_W'(cn0_offset_q[12]) <<< 8);
  end

  // Count carrier lock, which needs code lock
  assign phase_ok = locks_q[13].code_lock && phase_good_q[13];

  always_comb begin
    carrier_count_next = lock_step(
      '{locks_q[13].carrier_present, locks_q[13].carrier_absent, locks_q[13].carrier_lock},
      phase_ok,
      lock_on_q[13],
      lock_off_q[13]
    );
    carrier_present_next = carrier_count_next.present;
    carrier_absent_next = carrier_count_next.absent;
    carrier_lock_next = carrier_count_next.lock;
    if (!locks_q[13].code_lock) begin
      carrier_lock_next = 1'b0;
    end
  end

  // Arm the channel at carrier lock and keep it armed through a loss of carrier lock, so that a
  // slip that clears carrier lock keeps its average. Only a loss of code lock disarms it.
  assign carrier_armed_next = (carrier_armed_q[13] || carrier_lock_next) && locks_q[13].code_lock;

  // Scale the log ratio to dB-Hz with the offset added, and clamp. The offset went in as a
  // multiple of 256 ahead of the shift, which keeps the clamp stage free of an adder.
  assign cn0_wide = CN0_WIDE_W'(q_scaled_13 >>> 8);

  always_comb begin
    if (!cn0_valid_q[13] || (cn0_wide < 0)) begin
      cn0_next = '0;
    end else if (cn0_wide > $signed(CN0_WIDE_W'(16'hFFFF))) begin
      cn0_next = '1;
    end else begin
      cn0_next = CN0_W'(cn0_wide);
    end
  end

  // C/N0 at or above CN0_FLOOR << 8, decided on the scaled sum ahead of the clamp
  assign floor_ok_13 = (cn0_floor_q[13] == '0)
                    || (cn0_valid_q[13] && (q_scaled_13 >= $signed({3'b0, cn0_floor_q[13], 16'b0})));

  // Hold sine-BOC code lock clean only while both tests are clean and settled, C/N0 is at or
  // above the floor and no recovery runs. A dump that starts a recovery has already lost clean
  // lock, so the phase before it is enough.
  assign clean_13 = energy_clean_13 && side_clean_13 && floor_ok_13;
  assign clean_lock_13 = locks_q[13].code_lock &&
      (!boc_q[13] || (clean_13 && !rec_recovering_13));

  // Report sine-BOC code lock only while the channel is also armed. Recovery, WAIT and the kappa
  // ramp act on clean lock, so a carrier loop that pulls in slowly after a return starts no sweep.
  assign reported_13 = clean_lock_13 && (!boc_q[13] || carrier_armed_next);

  always_ff @(posedge clk) begin
    state_14 <= '{
        power: pp_q[13],
        pli: pli_q[13],
        locks: '{
            code_present: locks_q[13].code_present,
            code_absent: locks_q[13].code_absent,
            code_lock: locks_q[13].code_lock,
            carrier_present: carrier_present_next,
            carrier_absent: carrier_absent_next,
            carrier_lock: carrier_lock_next
        },
        cn0: cn0_next,
        sat: state_sat_q[13],
        reported: reported_13,
        side_peak: boc_q[13] && !clean_13,
        slip_avg: slip_avg_q[13],
        carrier_armed: carrier_armed_next
    };
    reported_15 <= state_14.reported;
    lock_rise_14 <= reported_13 && !reported_before_q[13];
    lock_rise_15 <= lock_rise_14;
    carrier_lock_15 <= state_14.locks.carrier_lock;
    cn0_15 <= state_14.cn0;
    sat_15 <= state_14.sat;
    side_peak_15 <= state_14.side_peak;
    boc_14 <= boc_q[13];
    boc_answer_15 <= boc_14;
  end

  // Sticky slip flags, set by dumps and taken by markers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_q <= '0;
    end else begin
      if (valid_q[MARKER_STAGE-1] && marker_q[MARKER_STAGE]) begin
        slip_q[channel_q[MARKER_STAGE]] <= 1'b0;
      end
      if (valid_q[5] && slip_dump_q[6]) begin
        slip_q[channel_q[6]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    present_13           <= present;
    lock_before_q[5]     <= locks_q[4].code_lock;
    reported_before_q[5] <= reported_4;
    for (int s = 6; s <= 13; s++) begin
      lock_before_q[s] <= lock_before_q[s-1];
      reported_before_q[s] <= reported_before_q[s-1];
    end
  end

  // Energy test and watchdog, then the recovery sequence
  spt_mon_pcf #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VEVL_ENABLE (VEVL_ENABLE)
  ) u_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (mon.req_valid && !mon.req_marker),
      .req_channel     (mon.req_channel),
      .req_first       (mon.req_first),
      .req_energy_early(mon.req_energy_early),
      .req_energy_late (mon.req_energy_late),
      .req_side_early  (mon.req_side_early),
      .req_side_late   (mon.req_side_late),
      .req_floor       (mon.req_floor),
      .req_avg_shift   (mon.req_avg_shift),
      .req_lock_on     (mon.req_lock_on),
      .req_lock_off    (mon.req_lock_off),
      .req_settle      (mon.req_boc_cfg.settle),
      .req_energy_thr  (mon.req_boc_cfg.energy_thr),
      .req_wd_thr      (mon.req_boc_cfg.wd_thr),
      .req_wd_limit    (mon.req_boc_cfg.wd_limit),
      .recovering_2    (rec_recovering_2),
      .returning_4     (rec_returning_4),
      .power_avg_8     (pp_8),
      .energy_5        (energy_5),
      .energy_clean_13 (energy_clean_13),
      .energy_trip_13  (energy_trip_13),
      .side_clean_13   (side_clean_13),
      .side_trip_13    (side_trip_13),
      .settling_13     (settling_13)
  );

  spt_mon_rec #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (mon.req_valid && !mon.req_marker),
      .req_channel    (mon.req_channel),
      .req_first      (mon.req_first),
      .req_boc        (mon.req_boc),
      .req_cfg        (mon.req_boc_cfg),
      .energy_5       (energy_5),
      .present_13     (present_13),
      .lock_before_13 (lock_before_q[13]),
      .code_lock_13   (locks_q[13].code_lock),
      .clean_lock_13  (clean_lock_13),
      .energy_trip_13 (energy_trip_13),
      .side_trip_13   (side_trip_13),
      .settling_13    (settling_13),
      .recovering_2   (rec_recovering_2),
      .recovering_13  (rec_recovering_13),
      .returning_4    (rec_returning_4),
      .returning_12   (rec_returning_12),
      .reseed_4       (reseed_4),
      .hold_15        (rec_hold_15),
      .step_15        (rec_step_15),
      .recovery_15    (rec_recovery_15),
      .failed_15      (rec_failed_15),
      .front_channel  (mon.front_channel),
      .front_kappa    (mon.front_kappa),
      .marker_channel (CHANNEL_W'(channel_q[MARKER_STAGE])),
      .marker_kappa   (marker_kappa),
      .marker_recovery(marker_recovery)
  );

  // Answer a marker from the stored state, a dump after the update and its recovery step
  assign marker_write = valid_q[MARKER_STAGE-1] && marker_q[MARKER_STAGE] && !first_q[MARKER_STAGE];
  assign dump_write = valid_q[WRITE_STAGE-1];
  assign dump_answer = valid_q[LAST-1];

  always_comb begin
    mon.rsp_valid = (valid_q[MARKER_STAGE-1] && marker_q[MARKER_STAGE]) || dump_answer;
    mon.rsp_tag = dump_answer ? tag_q[LAST] : tag_q[MARKER_STAGE];
    mon.rsp_code_lock = dump_answer ? reported_15 : reported_4;
    mon.rsp_lock_rise = dump_answer && lock_rise_15;
    mon.rsp_carrier_lock = dump_answer ? carrier_lock_15 : locks_q[MARKER_STAGE].carrier_lock;
    mon.rsp_cn0 = dump_answer ? cn0_15 : cn0_4;
    mon.rsp_sat = dump_answer ? sat_15 : state_sat_q[MARKER_STAGE];
    mon.rsp_side_peak = dump_answer ? side_peak_15 || rec_recovery_15
                                    : side_peak_4 || (marker_recovery && !first_q[MARKER_STAGE]);
    mon.rsp_slip = dump_answer ? slip_dump_q[15] : slip_q[channel_q[MARKER_STAGE]];
    mon.rsp_recovery = dump_answer ? rec_recovery_15 : marker_recovery && !first_q[MARKER_STAGE];
    mon.rsp_hold = rec_hold_15;
    mon.rsp_step = rec_step_15;
    mon.rsp_failed = rec_failed_15;
    mon.rsp_kappa = marker_kappa;
  end

  // Write back, clearing the saturation flag once a record has taken it
  always_comb begin
    if (dump_write) begin
      ram_wdata = state_14;
      ram_addr  = channel_q[WRITE_STAGE];
    end else begin
      ram_wdata = '{
          power: pp_old_q[MARKER_STAGE],
          pli: pli_old_4,
          locks: locks_q[MARKER_STAGE],
          cn0: cn0_4,
          sat: 1'b0,
          reported: reported_4,
          side_peak: side_peak_4,
          slip_avg: slip_old_4,
          carrier_armed: carrier_armed_q[MARKER_STAGE]
      };
      ram_addr = marker_write ? channel_q[MARKER_STAGE] : channel_q[READ_STAGE];
    end
    ram_we = marker_write || dump_write;
  end

  spt_ram_sp #(
      .WIDTH($bits(mon_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .en   (ram_read || ram_we),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
