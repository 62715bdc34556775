// Recovery sequencer and kappa ramp of sine-BOC channels

module spt_mon_rec
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64
) (
    input logic clk,
    input logic rst_n,

    // Request of a dump, with its settings
    input logic                     req_valid,
    input logic     [CHANNEL_W-1:0] req_channel,
    input logic                     req_first,
    input logic                     req_boc,
    input boc_cfg_t                 req_cfg,

    // Monitor results of the same dump
    input logic [ENERGY_W-1:0] energy_5,
    input logic                present_13,
    input logic                lock_before_13,
    input logic                code_lock_13,
    input logic                clean_lock_13,
    input logic                energy_trip_13,
    input logic                side_trip_13,
    input logic                settling_13,

    // Recovery running before the dump, early for the watchdog and late for clean lock
    output logic recovering_2,
    output logic recovering_13,

    // Dump skipped after the second return step, which restarts code lock and the tests
    output logic returning_4,
    output logic returning_12,

    // Reseed of the prompt average at the first dwell dump
    output logic reseed_4,

    // Decision of the dump in stage 15
    output logic                     hold_15,
    output logic signed [STEP_W-1:0] step_15,
    output logic                     recovery_15,
    output logic                     failed_15,

    // Kappa of a dump being issued, kappa and recovery of a marker
    input  logic [CHANNEL_W-1:0] front_channel,
    output logic [          7:0] front_kappa,
    input  logic [CHANNEL_W-1:0] marker_channel,
    output logic [          7:0] marker_kappa,
    output logic                 marker_recovery
);

  localparam int unsigned ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SMALL_W = 4;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned DIST_W = STEP_W + 1;
  localparam int unsigned PROD_W = DIST_W - 16;
  localparam int unsigned HALF_SUM_W = ENERGY_SUM_W / 2;
  localparam int unsigned DECIDE = 14;
  localparam int unsigned LAST = 15;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [SMALL_W-1:0] SMALL_MAX = '1;

  typedef enum logic [2:0] {
    PH_TRACK,
    PH_STEP_SKIP,
    PH_DWELL,
    PH_MOVE_SKIP1,
    PH_MOVE_SKIP2
  } phase_e;

  typedef struct packed {
    phase_e                   phase;
    logic                     wait_armed;
    logic [COUNT_W-1:0]       wait_count;
    logic [INDEX_W-1:0]       offset_index;
    logic [SMALL_W-1:0]       dwell_index;
    logic [ENERGY_SUM_W-1:0]  energy_sum;
    logic                     best_found;
    logic [INDEX_W-1:0]       best_index;
    logic [ENERGY_SUM_W-1:0]  best_energy;
    logic signed [STEP_W-1:0] move_rest;
    logic                     move_ends;
    logic [SMALL_W-1:0]       failed_sweeps;
    logic [SMALL_W-1:0]       unlocked;
    logic                     failed;
    logic [COUNT_W-1:0]       lock_run;
  } rec_state_t;

  localparam rec_state_t STATE_INIT = '{phase: PH_TRACK, wait_armed: 1'b1, default: '0};

  // Moves of the return, half the distance then the rest
  typedef struct packed {
    logic signed [STEP_W-1:0] half;
    logic signed [STEP_W-1:0] rest;
  } move_t;

  function automatic logic [COUNT_W-1:0] count_up(input logic [COUNT_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  function automatic logic [SMALL_W-1:0] small_up(input logic [SMALL_W-1:0] count);
    return (count == SMALL_MAX) ? count : count + 1'b1;
  endfunction

  // distance = offsets * STEP << 16, kept modulo 2^35, which the 34-bit moves need
  function automatic move_t split_move(input logic [PROD_W-1:0] offsets_step);
    logic signed [DIST_W-1:0] distance;
    logic signed [DIST_W-1:0] half;
    distance = {offsets_step, 16'b0};
    half = distance >>> 1;
    return '{half: half[STEP_W-1:0], rest: STEP_W'(distance - half)};
  endfunction

  logic                           valid_q           [      1:LAST];
  logic        [      ADDR_W-1:0] channel_q         [      1:LAST];
  logic                           first_q           [        1:13];
  logic                           boc_q             [      1:LAST];
  boc_cfg_t                       cfg_q             [         1:5];
  logic        [             7:0] pull_q            [    6:DECIDE];
  logic        [            15:0] rec_step_q        [    6:DECIDE];
  rec_state_t                     ram_rdata;
  logic        [      ADDR_W-1:0] ram_addr;
  rec_state_t                     state_q           [         4:7];
  rec_state_t                     state_late;
  logic        [             7:0] kappa_q           [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] active_q;
  logic        [             7:0] kappa_used_q      [    4:DECIDE];
  logic                           recovering_q      [        5:13];
  logic                           returning_q       [        5:12];

  // Values prepared from the state before the monitor answers
  logic signed [      PROD_W-1:0] best_product_5;
  logic signed [      PROD_W-1:0] restart_product_5;
  logic        [             8:0] kappa_sum_5;
  logic        [             7:0] kappa_ramp_q      [    6:DECIDE];
  logic                           more_offsets_q    [    5:DECIDE];
  logic        [     INDEX_W-1:0] next_offset_q     [    5:DECIDE];
  logic        [     SMALL_W-1:0] dwell_next_q      [    5:DECIDE];
  logic                           dwell_last_q      [    5:DECIDE];
  logic        [     SMALL_W-1:0] fails_next_q      [    5:DECIDE];
  logic                           fails_over_q      [    5:DECIDE];
  logic        [     SMALL_W-1:0] unlocked_next_q   [    5:DECIDE];
  logic                           unlocked_over_q   [    5:DECIDE];
  logic        [     COUNT_W-1:0] wait_next_q       [    5:DECIDE];
  logic                           wait_over_q       [    5:DECIDE];
  logic        [     COUNT_W-1:0] run_next_q        [    5:DECIDE];
  logic                           hold_met_q        [    5:DECIDE];
  logic                           ramp_met_q        [    5:DECIDE];
  move_t                          best_move_q       [    6:DECIDE];
  move_t                          restart_move_q    [    6:DECIDE];
  logic        [ENERGY_SUM_W-1:0] energy_sum_7;
  logic        [ENERGY_SUM_W-1:0] energy_sum_q      [    8:DECIDE];
  logic                           above_high_8;
  logic                           equal_high_8;
  logic                           above_low_8;
  logic                           larger_q          [    9:DECIDE];

  // Monitor results, registered
  logic                           present_14;
  logic                           lock_before_14;
  logic                           code_lock_14;
  logic                           clean_lock_14;
  logic                           trip_14;
  logic                           settling_14;
  logic                           lost_14;

  // Decision
  rec_state_t                     next;
  logic                           started;
  logic                           hold;
  logic                           better;
  logic signed [      STEP_W-1:0] step;
  logic        [             7:0] kappa_next;
  rec_state_t                     next_15;
  logic        [             7:0] kappa_next_15;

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
    channel_q[1] <= ADDR_W'(req_channel);
    first_q[1]   <= req_first;
    boc_q[1]     <= req_boc;
    cfg_q[1]     <= req_cfg;
    for (int s = 2; s <= LAST; s++) begin
      channel_q[s] <= channel_q[s-1];
      boc_q[s]     <= boc_q[s-1];
    end
    for (int s = 2; s <= 13; s++) begin
      first_q[s] <= first_q[s-1];
    end
    for (int s = 2; s <= 5; s++) begin
      cfg_q[s] <= cfg_q[s-1];
    end
    pull_q[6]     <= cfg_q[5].kappa_pull;
    rec_step_q[6] <= cfg_q[5].rec_step;
    for (int s = 7; s <= DECIDE; s++) begin
      pull_q[s]     <= pull_q[s-1];
      rec_step_q[s] <= rec_step_q[s-1];
    end
  end

  // Take the state and the kappa this dump uses, pull-in on the first dump of a session.
  // The state is read again for the decision, so that only prepared values travel.
  always_ff @(posedge clk) begin
    state_q[4]      <= first_q[3] ? STATE_INIT : ram_rdata;
    kappa_used_q[4] <= first_q[3] ? cfg_q[3].kappa_pull : kappa_q[channel_q[3]];
    for (int s = 5; s <= 7; s++) begin
      state_q[s] <= state_q[s-1];
    end
    for (int s = 5; s <= DECIDE; s++) begin
      kappa_used_q[s] <= kappa_used_q[s-1];
    end
    state_late <= first_q[13] ? STATE_INIT : ram_rdata;
  end

  assign reseed_4 = boc_q[4] && (state_q[4].phase == PH_DWELL) && (state_q[4].dwell_index == '0);

  // Flag a dump that finds a recovery running
  always_ff @(posedge clk) begin
    recovering_q[5] <= boc_q[4] && (state_q[4].phase != PH_TRACK);
    for (int s = 6; s <= 13; s++) begin
      recovering_q[s] <= recovering_q[s-1];
    end
  end

  assign recovering_13 = recovering_q[13];

  // Flag the dump that follows the second step of a return, also the return of a failed sweep
  assign returning_4 = boc_q[4] && (state_q[4].phase == PH_MOVE_SKIP2);

  always_ff @(posedge clk) begin
    returning_q[5] <= returning_4;
    for (int s = 6; s <= 12; s++) begin
      returning_q[s] <= returning_q[s-1];
    end
  end

  assign returning_12 = returning_q[12];

  // The flag of the channel's previous dump stands long before this dump, because dumps of one
  // channel are two blocks apart
  always_ff @(posedge clk) begin
    recovering_2 <= boc_q[1] && !first_q[1] && active_q[channel_q[1]];
  end

  // Prepare counts, moves and the ramp
  always_ff @(posedge clk) begin
    best_product_5 <= (PROD_W'($signed(
        {1'b0, state_q[4].best_index}
    )) - PROD_W'($signed(
        {1'b0, state_q[4].offset_index}
    ))) * PROD_W'($signed(
        {1'b0, cfg_q[4].rec_step}
    ));
    restart_product_5 <= -PROD_W'($signed(
        {1'b0, state_q[4].offset_index}
    )) * PROD_W'($signed(
        {1'b0, cfg_q[4].rec_step}
    ));
    kappa_sum_5 <= 9'(kappa_used_q[4]) + 9'(cfg_q[4].kappa_step);
    more_offsets_q[5] <= 9'(state_q[4].offset_index) + 9'd1 < 9'(cfg_q[4].rec_count);
    next_offset_q[5] <= state_q[4].offset_index + 1'b1;
    dwell_next_q[5] <= small_up(state_q[4].dwell_index);
    dwell_last_q[5] <= small_up(
        state_q[4].dwell_index
    ) >= ((cfg_q[4].rec_dwell == '0) ? SMALL_W'(1) : cfg_q[4].rec_dwell);
    fails_next_q[5] <= small_up(state_q[4].failed_sweeps);
    fails_over_q[5] <= small_up(state_q[4].failed_sweeps) >= cfg_q[4].rec_max_fail;
    unlocked_next_q[5] <= small_up(state_q[4].unlocked);
    unlocked_over_q[5] <= small_up(state_q[4].unlocked) >= cfg_q[4].rec_max_fail;
    wait_next_q[5] <= state_q[4].wait_count + 1'b1;
    wait_over_q[5] <= state_q[4].wait_count + 1'b1 >= cfg_q[4].rec_wait;
    run_next_q[5] <= count_up(state_q[4].lock_run);
    hold_met_q[5] <= count_up(state_q[4].lock_run) >= cfg_q[4].lock_hold;
    ramp_met_q[5] <= count_up(state_q[4].lock_run) >= cfg_q[4].ramp_hold;
    kappa_ramp_q[6]   <= (kappa_sum_5 < 9'(cfg_q[5].kappa_track)) ? kappa_sum_5[7:0]
                                                                  : cfg_q[5].kappa_track;
    best_move_q[6] <= split_move(best_product_5);
    restart_move_q[6] <= split_move(restart_product_5);
    for (int s = 7; s <= DECIDE; s++) begin
      kappa_ramp_q[s]   <= kappa_ramp_q[s-1];
      best_move_q[s]    <= best_move_q[s-1];
      restart_move_q[s] <= restart_move_q[s-1];
    end
    for (int s = 6; s <= DECIDE; s++) begin
      more_offsets_q[s]  <= more_offsets_q[s-1];
      next_offset_q[s]   <= next_offset_q[s-1];
      dwell_next_q[s]    <= dwell_next_q[s-1];
      dwell_last_q[s]    <= dwell_last_q[s-1];
      fails_next_q[s]    <= fails_next_q[s-1];
      fails_over_q[s]    <= fails_over_q[s-1];
      unlocked_next_q[s] <= unlocked_next_q[s-1];
      unlocked_over_q[s] <= unlocked_over_q[s-1];
      wait_next_q[s]     <= wait_next_q[s-1];
      wait_over_q[s]     <= wait_over_q[s-1];
      run_next_q[s]      <= run_next_q[s-1];
      hold_met_q[s]      <= hold_met_q[s-1];
      ramp_met_q[s]      <= ramp_met_q[s-1];
    end
  end

  // Add the dump's energy to the dwell sum and compare it with the best
  spt_lp_add #(
      .WIDTH(ENERGY_SUM_W)
  ) u_energy_sum (
      .clk(clk),
      .a  (state_q[5].energy_sum),
      .b  (ENERGY_SUM_W'(energy_5)),
      .sum(energy_sum_7)
  );

  always_ff @(posedge clk) begin
    energy_sum_q[8] <= energy_sum_7;
    above_high_8 <= energy_sum_7[ENERGY_SUM_W-1:HALF_SUM_W]
                  > state_q[7].best_energy[ENERGY_SUM_W-1:HALF_SUM_W];
    equal_high_8 <= energy_sum_7[ENERGY_SUM_W-1:HALF_SUM_W]
                  == state_q[7].best_energy[ENERGY_SUM_W-1:HALF_SUM_W];
    above_low_8 <= energy_sum_7[HALF_SUM_W-1:0] > state_q[7].best_energy[HALF_SUM_W-1:0];
    larger_q[9] <= above_high_8 || (equal_high_8 && above_low_8);
    for (int s = 9; s <= DECIDE; s++) begin
      energy_sum_q[s] <= energy_sum_q[s-1];
    end
    for (int s = 10; s <= DECIDE; s++) begin
      larger_q[s] <= larger_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    present_14     <= present_13;
    lock_before_14 <= lock_before_13;
    code_lock_14   <= code_lock_13;
    clean_lock_14  <= clean_lock_13;
    trip_14        <= energy_trip_13 || side_trip_13;
    settling_14    <= settling_13;
  end

  // Code lock is lost when the absence count clears it, which starts no recovery while settling
  assign lost_14 = lock_before_14 && !code_lock_14 && !settling_14;

  // Step the sequence by one dump
  always_comb begin
    next = state_late;
    started = 1'b0;
    step = '0;
    hold = state_late.phase != PH_TRACK;
    better = present_14 && (!state_late.best_found || larger_q[DECIDE]);
    next.lock_run = clean_lock_14 ? run_next_q[DECIDE] : '0;

    case (state_late.phase)
      PH_TRACK: begin
        if (state_late.wait_armed) begin
          next.wait_count = wait_next_q[DECIDE];
          if (clean_lock_14) begin
            next.wait_armed = 1'b0;
          end
        end
        if ((state_late.wait_armed && !clean_lock_14 && wait_over_q[DECIDE])
            || lost_14 || trip_14) begin
          next.phase        = PH_STEP_SKIP;
          next.wait_armed   = 1'b0;
          next.offset_index = '0;
          next.best_found   = 1'b0;
          next.best_energy  = '0;
          step              = FIRST_OFFSET;
          started           = 1'b1;
          hold              = 1'b1;
        end else if (clean_lock_14 && hold_met_q[DECIDE]) begin
          next.unlocked = '0;
        end
      end

      PH_STEP_SKIP: begin
        next.phase       = PH_DWELL;
        next.dwell_index = '0;
        next.energy_sum  = '0;
      end

      PH_DWELL: begin
        next.energy_sum  = energy_sum_q[DECIDE];
        next.dwell_index = dwell_next_q[DECIDE];
        if (dwell_last_q[DECIDE]) begin
          if (better) begin
            next.best_found  = 1'b1;
            next.best_index  = state_late.offset_index;
            next.best_energy = energy_sum_q[DECIDE];
          end
          if (more_offsets_q[DECIDE]) begin
            next.offset_index = next_offset_q[DECIDE];
            next.phase        = PH_STEP_SKIP;
            step              = {2'b00, rec_step_q[DECIDE], 16'b0};
          end else if (better || state_late.best_found) begin
            next.failed_sweeps = '0;
            next.move_ends     = 1'b1;
            next.phase         = PH_MOVE_SKIP1;
            if (!better) begin
              step           = best_move_q[DECIDE].half;
              next.move_rest = best_move_q[DECIDE].rest;
            end else begin
              next.move_rest = '0;
            end
          end else begin
            next.failed_sweeps = fails_next_q[DECIDE];
            if (fails_over_q[DECIDE]) begin
              next.failed = 1'b1;
            end else begin
              step              = restart_move_q[DECIDE].half;
              next.move_rest    = restart_move_q[DECIDE].rest;
              next.move_ends    = 1'b0;
              next.offset_index = '0;
              next.best_found   = 1'b0;
              next.best_energy  = '0;
              next.phase        = PH_MOVE_SKIP1;
            end
          end
        end
      end

      PH_MOVE_SKIP1: begin
        step       = state_late.move_rest;
        next.phase = PH_MOVE_SKIP2;
      end

      default: begin
        if (state_late.move_ends) begin
          next.phase      = PH_TRACK;
          next.wait_armed = 1'b1;
          next.wait_count = '0;
          next.unlocked   = unlocked_next_q[DECIDE];
          if (unlocked_over_q[DECIDE]) begin
            next.failed = 1'b1;
          end
        end else begin
          next.phase       = PH_DWELL;
          next.dwell_index = '0;
          next.energy_sum  = '0;
        end
      end
    endcase

    // Back to pull-in at a start, else ramp while lock has been clean long enough
    if (started) begin
      kappa_next = pull_q[DECIDE];
    end else if (clean_lock_14 && ramp_met_q[DECIDE]) begin
      kappa_next = kappa_ramp_q[DECIDE];
    end else begin
      kappa_next = kappa_used_q[DECIDE];
    end
  end

  always_ff @(posedge clk) begin
    next_15       <= next;
    kappa_next_15 <= kappa_next;
    hold_15       <= boc_q[DECIDE] && hold;
    step_15       <= boc_q[DECIDE] ? step : '0;
    recovery_15   <= boc_q[DECIDE] && (next.phase != PH_TRACK);
    failed_15     <= boc_q[DECIDE] && next.failed;
  end

  // Write the decision, read for the decision, or read for the preparation
  always_comb begin
    if (valid_q[LAST] && boc_q[LAST]) begin
      ram_addr = channel_q[LAST];
    end else if (valid_q[DECIDE-2]) begin
      ram_addr = channel_q[DECIDE-2];
    end else begin
      ram_addr = channel_q[2];
    end
  end

  // Kappa and the recovery flag of every channel, for the front and for markers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        kappa_q[c] <= '0;
      end
      active_q <= '0;
    end else if (valid_q[LAST] && boc_q[LAST]) begin
      kappa_q[channel_q[LAST]]  <= kappa_next_15;
      active_q[channel_q[LAST]] <= next_15.phase != PH_TRACK;
    end
  end

  assign front_kappa     = kappa_q[ADDR_W'(front_channel)];
  assign marker_kappa    = kappa_q[ADDR_W'(marker_channel)];
  assign marker_recovery = active_q[ADDR_W'(marker_channel)];

  spt_ram_sp #(
      .WIDTH($bits(rec_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .clk  (clk),
      .en   (valid_q[2] || valid_q[DECIDE-2] || (valid_q[LAST] && boc_q[LAST])),
      .we   (valid_q[LAST] && boc_q[LAST]),
      .addr (ram_addr),
      .wdata(next_15),
      .rdata(ram_rdata)
  );

endmodule
