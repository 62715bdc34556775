// Replica unit

module spt_rep
  import spt_pkg::*;
#(
    parameter bit VEVL_ENABLE = 1,
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic                clk,
    input logic                rst_n,
          spt_slot_if.datapath slot,
          spt_corr_if.rep      corr
);

  localparam int unsigned LOOKAHEAD = 8;
  localparam int unsigned LOOKAHEAD_W = $clog2(LOOKAHEAD + 1);
  localparam int unsigned LOOKAHEAD_INDEX_W = $clog2(LOOKAHEAD);
  localparam int unsigned WINDOW = 3;
  localparam int unsigned WINDOW_NEXT = WINDOW + 1;
  localparam int unsigned STEP_W = 34;
  localparam int unsigned DELTA_W = 3;
  localparam int unsigned INDEX_W = CODE_CHIP_W + 2;
  localparam int unsigned CYCLES_W = 32;
  localparam int unsigned CYCLES_HALF_W = CYCLES_W / 2;
  localparam logic [CYCLES_HALF_W-1:0] LOW_BELOW_MAX = {{(CYCLES_HALF_W - 1) {1'b1}}, 1'b0};
  localparam logic [CYCLES_HALF_W-1:0] LOW_ABOVE_MIN = CYCLES_HALF_W'(1);
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_STEP,
    ST_FILL,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // reduce base + delta into [0, len) for delta -3 to +2
  function automatic logic [CODE_CHIP_W-1:0] wrap_index(input logic [CODE_CHIP_W-1:0] base,
                                                        input logic signed [DELTA_W-1:0] delta,
                                                        input logic [CODE_CHIP_W-1:0] len);
    logic signed [INDEX_W-1:0] value;
    logic signed [INDEX_W-1:0] span;
    logic signed [INDEX_W-1:0] down;
    logic [CODE_CHIP_W-1:0]    up;
    logic [CODE_CHIP_W-1:0]    index;
    value = signed'(INDEX_W'(base)) + INDEX_W'(delta);
    span  = signed'(INDEX_W'(len));
    up    = CODE_CHIP_W'(value + span);
    down  = value - span;
    // lengths of 1 and 2 can wrap more than once
    if (len == CODE_CHIP_W'(1)) index = '0;
    else if (len == CODE_CHIP_W'(2)) index = CODE_CHIP_W'(value[0]);
    else if (value < 0) index = up;
    else if (down >= 0) index = down[CODE_CHIP_W-1:0];
    else index = value[CODE_CHIP_W-1:0];
    return index;
  endfunction

  // tell whether base + delta passes the top or the bottom end of [0, len)
  function automatic logic [1:0] wrap_sense(input logic [CODE_CHIP_W-1:0] base,
                                            input logic signed [DELTA_W-1:0] delta,
                                            input logic [CODE_CHIP_W-1:0] len);
    logic signed [INDEX_W-1:0] value;
    value = signed'(INDEX_W'(base)) + INDEX_W'(delta);
    return {value >= signed'(INDEX_W'(len)), value < 0};
  endfunction

  // slot control
  state_e                              state_q;
  logic                                switched_q;
  logic                                pend_armed_q;
  logic                                poison_q;
  logic        [      LOOKAHEAD_W-1:0] la_count_q;

  // slot inputs held for the slot
  logic        [        CHANNEL_W-1:0] channel_q;
  logic        [      BLOCK_TAG_W-1:0] block_tag_q;
  logic        [        SESSION_W-1:0] session_q;
  eng_cfg_t                            cfg_old_q;
  logic        [            GEN_W-1:0] gen_old_q;
  eng_cfg_t                            pend_cfg_q;
  logic        [            GEN_W-1:0] pend_gen_q;
  logic                                upd_valid_q;
  logic        [                 31:0] upd_code_rate_q;
  logic signed [                 31:0] upd_carrier_rate_q;
  logic        [                 31:0] step_frac_q;
  logic                                meas_hit_q;
  logic        [         OFFSET_W-1:0] meas_offset_q;

  // channel state
  nco_state_t                          nco_q;
  logic                                boundary_q;
  logic        [     CORR_COUNT_W-1:0] count_q;
  logic        [        LOOKAHEAD-1:0] la_q;

  // measurement capture
  logic        [            GEN_W-1:0] marker_gen_q;
  logic        [      CODE_CHIP_W-1:0] marker_chip_q;
  logic        [                 31:0] marker_frac_q;
  logic        [      SEC_INDEX_W-1:0] marker_sec_q;
  logic        [                 31:0] marker_phase_q;
  logic signed [                 31:0] marker_cycles_q;
  logic        [     CORR_COUNT_W-1:0] marker_count_q;

  // code step
  logic        [                 31:0] step_frac_sum;
  logic                                load_carry;
  logic                                step_carry_q;
  logic signed [          DELTA_W-1:0] step_delta;
  logic        [                 31:0] load_step_frac;
  logic        [      CODE_CHIP_W-1:0] chip_below_q;
  logic        [      CODE_CHIP_W-1:0] chip_at_q;
  logic        [      CODE_CHIP_W-1:0] chip_above_q;
  logic        [                  1:0] sense_at_q;
  logic        [                  1:0] sense_above_q;
  logic        [      CODE_CHIP_W-1:0] epoch_at_q;
  logic        [      CODE_CHIP_W-1:0] epoch_above_q;
  logic        [      CODE_CHIP_W-1:0] chip_new;
  logic                                chip_over;
  logic                                chip_under;
  logic        [      CODE_CHIP_W-1:0] chip_back;
  logic        [      CODE_CHIP_W-1:0] epoch_new;
  logic        [      SEC_INDEX_W-1:0] sec_minus2;
  logic        [      SEC_INDEX_W-1:0] sec_minus1;
  logic        [      SEC_INDEX_W-1:0] sec_plus1;
  logic        [      SEC_INDEX_W-1:0] sec_new;
  logic        [      SEC_INDEX_W-1:0] sec_back;

  // sample advance
  logic                                fire;
  logic                                last_fire;
  logic                                switch_now;
  logic                                use_new;
  logic        [      CODE_CHIP_W-1:0] code_len_now;
  logic        [      CODE_CHIP_W-1:0] epoch_len_now;
  logic        [                  7:0] integ_now;
  logic        [        SEC_LEN_W-1:0] sec_len_now;
  logic        [            GEN_W-1:0] gen_now;
  logic        [                 32:0] phase_sum;
  logic        [                  1:0] phase_twice_top;
  logic                                phase_carry_next;
  logic                                phase_carry;
  logic                                phase_carry_q;
  logic                                cycle_up_q;
  logic                                cycle_down_q;
  logic                                cycles_low_max_q;
  logic                                cycles_low_min_q;
  logic        [    CYCLES_HALF_W-1:0] cycles_low;
  logic        [    CYCLES_HALF_W-1:0] cycles_high;
  logic        [                 32:0] frac_sum;
  logic        [                  1:0] twice_top;
  logic                                carry_next;
  logic                                code_carry_q;
  logic                                code_carry;
  logic                                chip_wrap;
  logic                                epoch_wrap;
  logic                                count_wrap;
  logic                                sec_wrap;
  logic                                marker_hit;
  logic        [        LOOKAHEAD-1:0] la_next;
  logic        [LOOKAHEAD_INDEX_W-1:0] la_write;
  logic                                pop;

  // chip feed
  logic                                feed_active;
  logic                                feed_push;
  logic                                feed_bit;
  logic                                feed_ready;
  logic                                feed_error;

  logic                                primed;
  logic                                smp_ready;

  // accept samples from the primed cycle on, the feed then stays four bits ahead
  assign fire = slot.smp_valid && smp_ready;
  assign last_fire = fire && (slot.smp_offset == LAST_OFFSET);
  assign primed = (state_q == ST_FILL) && (la_count_q >= LOOKAHEAD_W'(WINDOW_NEXT)) && feed_ready;
  assign smp_ready = (primed || (state_q == ST_RUN)) && (la_count_q >= LOOKAHEAD_W'(WINDOW_NEXT));

  // track the slot state and its flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      switched_q   <= 1'b0;
      pend_armed_q <= 1'b0;
      poison_q     <= 1'b0;
    end else if (slot.load) begin
      state_q      <= ST_STEP;
      switched_q   <= 1'b0;
      pend_armed_q <= slot.pend_valid;
      poison_q     <= 1'b0;
    end else if (slot.kill) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_STEP:  state_q <= ST_FILL;
        ST_FILL:  if (primed) state_q <= ST_RUN;
        ST_DRAIN: if (corr.drained) state_q <= ST_IDLE;
        default:  ;
      endcase
      if (last_fire) state_q <= ST_DRAIN;
      if (switch_now) begin
        switched_q   <= 1'b1;
        pend_armed_q <= 1'b0;
      end
      // The scheduler takes the channel down on a code parity error, so no further record
      // of the slot may leave.
      if (feed_error) poison_q <= 1'b1;
    end
  end

  // take the slot inputs at load
  always_ff @(posedge clk) begin
    if (slot.load) begin
      channel_q          <= slot.channel;
      block_tag_q        <= slot.block_tag;
      session_q          <= slot.ctx.session;
      cfg_old_q          <= slot.ctx.cfg;
      gen_old_q          <= slot.ctx.gen;
      pend_cfg_q         <= slot.pend_cfg;
      pend_gen_q         <= slot.pend_gen;
      upd_valid_q        <= slot.upd_valid;
      upd_code_rate_q    <= slot.upd_code_rate;
      upd_carrier_rate_q <= slot.upd_carrier_rate;
      step_frac_q        <= load_step_frac;
      step_carry_q       <= load_carry;
      meas_hit_q         <= slot.meas_hit;
      meas_offset_q      <= slot.meas_offset;
    end
  end

  // apply the code step after load, t = frac + s and d = floor(t / 2^32)
  // The carry of t and the chips at d - 1, d and d + 1 are found in the load cycle already, from
  // the slot inputs, so that the step cycle only chooses among registered values.
  assign step_delta = slot.upd_valid
      ? {slot.upd_code_step[STEP_W-1], slot.upd_code_step[STEP_W-1:32]} : '0;
  assign load_step_frac = slot.upd_valid ? slot.upd_code_step[31:0] : '0;
  assign load_carry = 1'(({1'b0, slot.ctx.nco.code_frac} + {1'b0, load_step_frac}) >> 32);
  assign step_frac_sum = nco_q.code_frac + step_frac_q;

  always_ff @(posedge clk) begin
    if (slot.load) begin
      chip_below_q <= wrap_index(slot.ctx.nco.code_chip, step_delta - 1'b1, slot.ctx.cfg.code_len);
      chip_at_q <= wrap_index(slot.ctx.nco.code_chip, step_delta, slot.ctx.cfg.code_len);
      chip_above_q <= wrap_index(slot.ctx.nco.code_chip, step_delta + 1'b1, slot.ctx.cfg.code_len);
      sense_at_q <= wrap_sense(slot.ctx.nco.code_chip, step_delta, slot.ctx.cfg.code_len);
      sense_above_q <= wrap_sense(slot.ctx.nco.code_chip, step_delta + 1'b1, slot.ctx.cfg.code_len);
      epoch_at_q <= wrap_index(slot.ctx.nco.epoch_chip, step_delta, slot.ctx.cfg.epoch_len);
      epoch_above_q <= wrap_index(
          slot.ctx.nco.epoch_chip, step_delta + 1'b1, slot.ctx.cfg.epoch_len
      );
    end
  end

  assign chip_new = step_carry_q ? chip_above_q : chip_at_q;
  assign {chip_over, chip_under} = step_carry_q ? sense_above_q : sense_at_q;
  assign chip_back = step_carry_q ? chip_at_q : chip_below_q;
  assign epoch_new = step_carry_q ? epoch_above_q : epoch_at_q;

  // move the secondary index by one per wrap, and once more for the feed start
  always_comb begin
    logic [SEC_LEN_W-1:0] length;
    length    = cfg_old_q.sec_len;
    sec_plus1 = SEC_INDEX_W'(nco_q.sec_index + 1'b1);
    if (length == '0 || SEC_LEN_W'(nco_q.sec_index) + 1'b1 == length) sec_plus1 = '0;
    sec_minus1 = SEC_INDEX_W'(nco_q.sec_index - 1'b1);
    if (length == '0) sec_minus1 = '0;
    else if (nco_q.sec_index == '0) sec_minus1 = SEC_INDEX_W'(length - 1'b1);
    sec_minus2 = SEC_INDEX_W'(nco_q.sec_index - 2'd2);
    if (length <= SEC_LEN_W'(1)) sec_minus2 = '0;
    else if (nco_q.sec_index == '0) sec_minus2 = SEC_INDEX_W'(length - 2'd2);
    else if (nco_q.sec_index == SEC_INDEX_W'(1)) sec_minus2 = SEC_INDEX_W'(length - 1'b1);

    if (chip_over) sec_new = sec_plus1;
    else if (chip_under) sec_new = sec_minus1;
    else sec_new = nco_q.sec_index;

    if (chip_new != '0) sec_back = sec_new;
    else if (chip_over) sec_back = nco_q.sec_index;
    else if (chip_under) sec_back = sec_minus2;
    else sec_back = sec_minus1;
  end

  // advance the carrier and code NCOs by one sample
  // A pending generation governs its epoch sample already, counters and gates alike.
  assign use_new = switched_q || (boundary_q && pend_armed_q);
  assign switch_now = fire && boundary_q && pend_armed_q;
  assign code_len_now = use_new ? pend_cfg_q.code_len : cfg_old_q.code_len;
  assign epoch_len_now = use_new ? pend_cfg_q.epoch_len : cfg_old_q.epoch_len;
  assign integ_now = use_new ? pend_cfg_q.integ_epochs : cfg_old_q.integ_epochs;
  assign sec_len_now = use_new ? pend_cfg_q.sec_len : cfg_old_q.sec_len;
  assign gen_now = use_new ? pend_gen_q : gen_old_q;

  assign phase_sum = {1'b0, nco_q.carrier_phase} + {1'b0, nco_q.carrier_rate};
  assign frac_sum = {1'b0, nco_q.code_frac} + {1'b0, nco_q.code_rate};
  assign code_carry = code_carry_q;
  assign chip_wrap = ({1'b0, nco_q.code_chip} + 1'b1) == {1'b0, code_len_now};
  assign epoch_wrap = ({1'b0, nco_q.epoch_chip} + 1'b1) == {1'b0, epoch_len_now};
  assign count_wrap = ({1'b0, nco_q.epoch_count} + 1'b1) >= {1'b0, integ_now};
  assign sec_wrap = (sec_len_now == '0) || ((SEC_LEN_W'(nco_q.sec_index) + 1'b1) == sec_len_now);
  assign marker_hit = meas_hit_q && (slot.smp_offset == meas_offset_q);
  assign pop = fire && code_carry;

  always_ff @(posedge clk) begin
    if (slot.load) begin
      nco_q      <= slot.ctx.nco;
      boundary_q <= slot.ctx.boundary;
      count_q    <= slot.ctx.corr_count;
    end else if (state_q == ST_STEP) begin
      nco_q.code_frac  <= step_frac_sum;
      nco_q.code_chip  <= chip_new;
      nco_q.epoch_chip <= epoch_new;
      nco_q.sec_index  <= sec_new;
      if (upd_valid_q) begin
        nco_q.code_rate    <= upd_code_rate_q;
        nco_q.carrier_rate <= upd_carrier_rate_q;
      end
    end else if (fire) begin
      nco_q.carrier_phase <= phase_sum[31:0];
      if (cycle_up_q) begin
        nco_q.carrier_cycles[CYCLES_HALF_W-1:0] <= cycles_low + 1'b1;
        if (cycles_low_max_q) nco_q.carrier_cycles[CYCLES_W-1:CYCLES_HALF_W] <= cycles_high + 1'b1;
      end else if (cycle_down_q) begin
        nco_q.carrier_cycles[CYCLES_HALF_W-1:0] <= cycles_low - 1'b1;
        if (cycles_low_min_q) nco_q.carrier_cycles[CYCLES_W-1:CYCLES_HALF_W] <= cycles_high - 1'b1;
      end
      nco_q.code_frac <= frac_sum[31:0];
      if (code_carry) begin
        nco_q.code_chip  <= chip_wrap ? '0 : nco_q.code_chip + 1'b1;
        nco_q.epoch_chip <= epoch_wrap ? '0 : nco_q.epoch_chip + 1'b1;
        if (chip_wrap) nco_q.sec_index <= sec_wrap ? '0 : nco_q.sec_index + 1'b1;
        if (epoch_wrap) nco_q.epoch_count <= count_wrap ? '0 : nco_q.epoch_count + 1'b1;
      end
      boundary_q <= code_carry && epoch_wrap && count_wrap;
      count_q    <= count_q + 1'b1;
    end
  end

  // Count carrier cycles in halves, the high half moving by flags of the low half
  assign cycles_low  = nco_q.carrier_cycles[CYCLES_HALF_W-1:0];
  assign cycles_high = nco_q.carrier_cycles[CYCLES_W-1:CYCLES_HALF_W];

  always_ff @(posedge clk) begin
    if (slot.load) begin
      cycles_low_max_q <= &slot.ctx.nco.carrier_cycles[CYCLES_HALF_W-1:0];
      cycles_low_min_q <= ~|slot.ctx.nco.carrier_cycles[CYCLES_HALF_W-1:0];
    end else if ((state_q != ST_STEP) && fire) begin
      if (cycle_up_q) begin
        cycles_low_max_q <= cycles_low == LOW_BELOW_MAX;
        cycles_low_min_q <= cycles_low_max_q;
      end else if (cycle_down_q) begin
        cycles_low_max_q <= cycles_low_min_q;
        cycles_low_min_q <= cycles_low == LOW_ABOVE_MIN;
      end
    end
  end

  // Register the code and carrier carries a sample ahead, x + 2 rate passing 2^32 once more than
  // x + rate. A load or a step changes the NCO without a fire, and the next cycle takes the carries
  // from the sums; no sample fires in the two cycles after either. The carrier cycle count moves
  // by flags registered alike.
  assign twice_top = 2'(({2'b0, nco_q.code_frac} + {1'b0, nco_q.code_rate, 1'b0}) >> 32);
  assign carry_next = code_carry_q ? twice_top[1] : (|twice_top);
  assign phase_twice_top =
      2'(({2'b0, nco_q.carrier_phase} + {1'b0, nco_q.carrier_rate, 1'b0}) >> 32);
  assign phase_carry_next = phase_carry_q ? phase_twice_top[1] : (|phase_twice_top);
  assign phase_carry = fire ? phase_carry_next : phase_sum[32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_carry_q  <= 1'b0;
      phase_carry_q <= 1'b0;
      cycle_up_q    <= 1'b0;
      cycle_down_q  <= 1'b0;
    end else begin
      code_carry_q  <= fire ? carry_next : frac_sum[32];
      phase_carry_q <= phase_carry;
      cycle_up_q    <= phase_carry && !nco_q.carrier_rate[31];
      cycle_down_q  <= !phase_carry && nco_q.carrier_rate[31];
    end
  end

  // keep replica bits of chip-1, chip, chip+1 and the chips ahead
  always_comb begin
    la_write = la_count_q[LOOKAHEAD_INDEX_W-1:0] - LOOKAHEAD_INDEX_W'(pop);
    la_next  = pop ? (la_q >> 1) : la_q;
    if (feed_push) la_next[la_write] = feed_bit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || slot.load) la_count_q <= '0;
    else la_count_q <= la_count_q + LOOKAHEAD_W'(feed_push) - LOOKAHEAD_W'(pop);
  end

  always_ff @(posedge clk) begin
    la_q <= la_next;
  end

  // capture the measurement sample
  always_ff @(posedge clk) begin
    if (fire && marker_hit) begin
      marker_gen_q    <= gen_now;
      marker_chip_q   <= nco_q.code_chip;
      marker_frac_q   <= nco_q.code_frac;
      marker_sec_q    <= nco_q.sec_index;
      marker_phase_q  <= nco_q.carrier_phase;
      marker_cycles_q <= nco_q.carrier_cycles;
      marker_count_q  <= count_q;
    end
  end

  // feed replica bits from the code RAM
  assign feed_active = (state_q == ST_FILL) || (state_q == ST_RUN);

  spt_rep_feed #(
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (slot.load || slot.kill),
      .start        (state_q == ST_STEP),
      .start_chip   (chip_back),
      .start_sec    (sec_back),
      .code_len     (cfg_old_q.code_len),
      .sec_len      (cfg_old_q.sec_len),
      .active       (feed_active),
      .space        (la_count_q < LOOKAHEAD_W'(LOOKAHEAD)),
      .push         (feed_push),
      .push_bit     (feed_bit),
      .ready        (feed_ready),
      .error        (feed_error),
      .code_rd      (slot.code_rd),
      .code_rd_addr (slot.code_rd_addr),
      .code_rd_valid(slot.code_rd_valid),
      .code_rd_data (slot.code_rd_data),
      .code_rd_err  (slot.code_rd_err)
  );

  // place the replicas and open their gates
  spt_rep_gate #(
      .VEVL_ENABLE(VEVL_ENABLE)
  ) u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (slot.load || slot.kill),
      .boc_old    (cfg_old_q.boc),
      .m_old      (cfg_old_q.boc_m),
      .spacing_old(cfg_old_q.half_spacing),
      .boc_new    (pend_cfg_q.boc),
      .m_new      (pend_cfg_q.boc_m),
      .spacing_new(pend_cfg_q.half_spacing),
      .in_valid   (fire),
      .in_new_cfg (use_new),
      .in_frac    (nco_q.code_frac),
      .in_window  (la_q[WINDOW-1:0]),
      .in_sample  (slot.smp_data),
      .in_phase   (nco_q.carrier_phase[31:32-CARRIER_INDEX_W]),
      .in_offset  (slot.smp_offset),
      .in_gen     (switched_q ? pend_gen_q : gen_old_q),
      .in_dump    (boundary_q),
      .in_marker  (marker_hit),
      .in_last    (slot.smp_offset == LAST_OFFSET),
      .wipe_sample(corr.wipe_sample),
      .wipe_phase (corr.wipe_phase),
      .beat_valid (corr.beat_valid),
      .beat_open  (corr.beat_open),
      .beat_negate(corr.beat_negate),
      .beat_offset(corr.beat_offset),
      .beat_gen   (corr.beat_gen),
      .beat_dump  (corr.beat_dump),
      .beat_marker(corr.beat_marker),
      .beat_last  (corr.beat_last)
  );

  // drive the correlator
  assign corr.start         = slot.load;
  assign corr.flush         = slot.kill;
  assign corr.start_acc     = slot.ctx.acc;
  assign corr.start_sat     = slot.ctx.sat;
  assign corr.start_nsamp   = slot.ctx.nsamp;
  assign corr.channel       = channel_q;
  assign corr.session       = session_q;
  assign corr.block_tag     = block_tag_q;
  assign corr.code_rate     = nco_q.code_rate;
  assign corr.carrier_rate  = nco_q.carrier_rate;
  assign corr.mute          = poison_q;
  assign corr.marker_offset = meas_offset_q;
  assign corr.marker_gen    = marker_gen_q;
  assign corr.marker_chip   = marker_chip_q;
  assign corr.marker_frac   = marker_frac_q;
  assign corr.marker_sec    = marker_sec_q;
  assign corr.marker_phase  = marker_phase_q;
  assign corr.marker_cycles = marker_cycles_q;
  assign corr.marker_count  = marker_count_q;

  // answer the scheduler and write the context back
  assign slot.primed        = primed;
  assign slot.smp_ready     = smp_ready;
  assign slot.done          = (state_q == ST_DRAIN) && corr.drained;

  always_comb begin
    slot.ctx_out.nco        = nco_q;
    slot.ctx_out.acc        = corr.acc;
    slot.ctx_out.sat        = corr.sat;
    slot.ctx_out.nsamp      = corr.nsamp;
    slot.ctx_out.corr_count = count_q;
    slot.ctx_out.boundary   = boundary_q;
    slot.ctx_out.cfg        = switched_q ? pend_cfg_q : cfg_old_q;
    slot.ctx_out.gen        = switched_q ? pend_gen_q : gen_old_q;
    slot.ctx_out.session    = session_q;
  end

endmodule
