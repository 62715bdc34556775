// Loop processor testbench

module tb_lp #(
  parameter int NUM_ENGINES = 8,
  parameter int VEVL_ENABLE = 1
);
  import spt_pkg::*;
  import spt_lp_model_pkg::*;
  import spt_lp_tb_pkg::*;
  import spt_lp_boc_pkg::*;

  localparam int NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;

  logic clk;
  logic rst_n;

  spt_dump_if  dump_bus [NUM_ENGINES] (.clk(clk), .rst_n(rst_n));
  spt_upd_if   upd_bus [NUM_ENGINES] (.clk(clk), .rst_n(rst_n));
  spt_lpcfg_if lpcfg_bus (.clk(clk), .rst_n(rst_n));
  spt_stat_if  stat_bus (.clk(clk), .rst_n(rst_n));
  spt_rec_if   rec_bus (.clk(clk), .rst_n(rst_n));

  spt_lp #(
    .NUM_ENGINES(NUM_ENGINES),
    .VEVL_ENABLE(VEVL_ENABLE)
  ) u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .dump (dump_bus),
    .upd  (upd_bus),
    .cfg  (lpcfg_bus),
    .stat (stat_bus),
    .rec  (rec_bus)
  );

  // Flat copies of the engine buses
  logic      dump_valid [NUM_ENGINES];
  dump_rec_t dump_data [NUM_ENGINES];
  logic      dump_ready [NUM_ENGINES];
  logic      upd_valid [NUM_ENGINES];
  nco_upd_t  upd_data [NUM_ENGINES];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign dump_bus[e].valid = dump_valid[e];
    assign dump_bus[e].rec = dump_data[e];
    assign dump_ready[e] = dump_bus[e].ready;
    assign upd_valid[e] = upd_bus[e].valid;
    assign upd_data[e] = upd_bus[e].upd;
  end

  lp_env env;
  bit held_valid [NUM_ENGINES];
  dump_rec_t held_data [NUM_ENGINES];
  string test_name;
  longint max_cycles;
  bit running_cycles;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles (%s)", max_cycles, test_name);
    if (env != null) $display("%s", env.summary());
    $fatal(1, "watchdog");
  end

  // Bus activity of one cycle: take, check, then drive
  task automatic bus_cycle();
    bit taken [NUM_ENGINES];
    bit pending;
    bit any_taken;
    int channel;
    bit bank;
    int word;
    logic [31:0] data;
    logic [7:0] tag;
    bit running;
    logic [3:0] gen;
    dump_rec_t rec;

    env.cycle++;

    // Check that the testbench keeps a waiting record unchanged
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (held_valid[e] && (dump_valid[e] !== 1'b1 || dump_data[e] !== held_data[e]))
        env.error($sformatf("testbench dropped or changed the waiting record of engine %0d", e));
      held_valid[e] = dump_valid[e] && dump_ready[e] !== 1'b1;
      held_data[e] = dump_data[e];
    end

    // Take accepted records
    pending = 1'b0;
    any_taken = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      taken[e] = 1'b0;
      if (dump_valid[e]) begin
        if ($isunknown(dump_ready[e])) env.error($sformatf("engine %0d ready is unknown", e));
        if (dump_ready[e] === 1'b1) begin
          taken[e] = 1'b1;
          any_taken = 1'b1;
          env.on_accept(e, dump_data[e]);
        end else begin
          pending = 1'b1;
        end
      end
    end
    env.note_interval(pending, any_taken);

    // Check outputs
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if ($isunknown(upd_valid[e])) env.error($sformatf("engine %0d update valid is unknown", e));
      else if (upd_valid[e]) env.check_upd(e, upd_data[e]);
    end
    if ($isunknown(stat_bus.valid)) env.error("status valid is unknown");
    else if (stat_bus.valid) env.check_stat(stat_bus.status);
    if ($isunknown(rec_bus.valid)) env.error("record valid is unknown");
    else if (rec_bus.valid) env.check_rec(rec_bus.rec);

    // Drive configuration and session events
    if (env.next_cfg(channel, bank, word, data)) begin
      lpcfg_bus.cfg_valid <= 1'b1;
      lpcfg_bus.cfg_channel <= CHANNEL_W'(channel);
      lpcfg_bus.cfg_bank <= bank;
      lpcfg_bus.cfg_word <= CFG_WORD_W'(word);
      lpcfg_bus.cfg_data <= data;
    end else begin
      lpcfg_bus.cfg_valid <= 1'b0;
      lpcfg_bus.cfg_channel <= 'x;
      lpcfg_bus.cfg_bank <= 'x;
      lpcfg_bus.cfg_word <= 'x;
      lpcfg_bus.cfg_data <= 'x;
    end
    if (env.next_session(channel, tag, running, gen)) begin
      lpcfg_bus.sess_valid <= 1'b1;
      lpcfg_bus.sess_channel <= CHANNEL_W'(channel);
      lpcfg_bus.sess_tag <= tag;
      lpcfg_bus.sess_running <= running;
      lpcfg_bus.sess_gen <= gen;
    end else begin
      lpcfg_bus.sess_valid <= 1'b0;
      lpcfg_bus.sess_channel <= 'x;
      lpcfg_bus.sess_tag <= 'x;
      lpcfg_bus.sess_running <= 'x;
      lpcfg_bus.sess_gen <= 'x;
    end

    // Present the next record of each engine
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!dump_valid[e] || taken[e]) begin
        if (env.next_record(e, rec)) begin
          dump_valid[e] <= 1'b1;
          dump_data[e] <= rec;
        end else begin
          dump_valid[e] <= 1'b0;
        end
      end
    end
  endtask

  initial begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_valid[e] = 1'b0;
      dump_data[e] = '0;
      held_valid[e] = 1'b0;
    end
    lpcfg_bus.cfg_valid = 1'b0;
    lpcfg_bus.sess_valid = 1'b0;
    rst_n = 1'b0;
    env = new(NUM_ENGINES);
    env.model.vevl_enable = VEVL_ENABLE != 0;
    running_cycles = 1'b0;

    // Check that reset holds the outputs low
    repeat (4) @(posedge clk);
    for (int e = 0; e < NUM_ENGINES; e++)
      if (upd_valid[e] !== 1'b0) env.error($sformatf("engine %0d update valid not low in reset", e));
    if (stat_bus.valid !== 1'b0) env.error("status valid not low in reset");
    if (rec_bus.valid !== 1'b0) env.error("record valid not low in reset");
    rst_n <= 1'b1;
    running_cycles <= 1'b1;
  end

  // Sample and drive like a flop, so that every simulator sees the same edge
  always @(posedge clk) begin
    if (running_cycles) bus_cycle();
  end

  // Waits
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_queued_below(int n);
    while (env.queued() >= n) @(posedge clk);
  endtask

  // Wait for the streams to empty and the outputs to come, at most drain_limit cycles
  task automatic wait_idle(int settle = 64, int drain_limit = 20000);
    int waited;
    while (env.queued() != 0) @(posedge clk);
    waited = 0;
    while (env.outstanding() != 0 && waited < drain_limit) begin
      @(posedge clk);
      waited++;
    end
    if (env.outstanding() != 0) env.flush_outstanding();
    repeat (settle) @(posedge clk);
  endtask

  task automatic progress(string what);
    $display("[%0d] %s: %s", env.cycle, what, env.summary());
  endtask

  // Configure and start a channel with both banks drawn
  task automatic bring_up(int channel, bit extreme = 1'b0);
    lp_chan_stim ch;
    ch = env.chan[channel];
    ch.bank[0].draw(extreme);
    ch.bank[1].draw(extreme);
    ch.gen = 4'($urandom);
    env.queue_bank(channel, ch.gen[0]);
    ch.tag = 8'($urandom);
    env.start(channel);
  endtask

  // One dump of a channel, with markers around it now and then
  task automatic push_dump(int channel, int marker_percent = 30);
    lp_chan_stim ch;
    ch = env.chan[channel];
    if (chance(marker_percent)) env.push(ch.make_marker_ahead());
    env.push(ch.make_dump(ch.draw_nsamp()));
    if (chance(marker_percent / 3)) env.push(ch.make_marker(ch.last_sample));
  endtask

  // Rewrite the bank that the running generation does not use, then switch to it
  task automatic next_generation(int channel);
    lp_chan_stim ch;
    bit other;
    ch = env.chan[channel];
    other = ~ch.gen[0];
    ch.bank[other].draw(chance(15));
    env.queue_bank(channel, other);
    ch.gen = ch.gen + 4'd1;
  endtask

  // lp_basic: a few channels, random records, sessions and generations on the way
  task automatic test_basic();
    int active[$];
    int idle_channel;
    int rounds;
    int c;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 150;
    for (int i = 0; i < 12; i++) begin
      c = $urandom_range(0, NUM_CHANNELS - 1);
      if (!(c inside {active})) active.push_back(c);
    end
    do idle_channel = $urandom_range(0, NUM_CHANNELS - 1); while (idle_channel inside {active});
    foreach (active[i]) begin
      if (chance(25)) env.chan[active[i]].last_sample = (64'hFFFF_FFFD << 9) + $urandom_range(0, 511);
      bring_up(active[i], chance(20));
    end
    env.bubble_percent = 10;
    for (int r = 0; r < rounds; r++) begin
      foreach (active[i]) begin
        c = active[i];
        if (chance(70)) push_dump(c);
        if (chance(3)) begin
          // Records of a session that has already ended
          dump_rec_t stale;
          stale = env.chan[c].make_marker(env.chan[c].last_sample);
          stale.session = stale.session - 8'd1 - 8'($urandom_range(0, 3));
          env.push(stale);
          stale = env.chan[c].make_dump(env.chan[c].draw_nsamp());
          stale.session = stale.session + 8'd100 + 8'($urandom_range(0, 3));
          env.push(stale);
        end
        if (chance(2)) begin
          env.start(c);
          env.chan[c].draw_signal();
        end
        if (chance(3)) next_generation(c);
      end
      if (chance(10)) begin
        // Records of a channel that was never started
        env.chan[idle_channel].started = 1'b0;
        env.push(env.chan[idle_channel].make_dump(2048));
      end
      if (chance(20)) begin
        // Background writes to a bank nobody uses
        c = $urandom_range(0, NUM_CHANNELS - 1);
        env.queue_cfg(c, ~env.chan[c].gen[0], $urandom_range(0, LP_CFG_WORDS - 1), $urandom);
      end
      wait_cycles($urandom_range(0, 700));
      wait_queued_below(24);
      if (r % 25 == 24) progress($sformatf("round %0d", r + 1));
    end
    wait_idle();
  endtask

  // Latency of a lone record on an idle loop processor
  task automatic lone_latency(int channel, bit marker, output longint latency);
    env.last_output = 0;
    env.first_present = -1;
    if (marker) env.push(env.chan[channel].make_marker(env.chan[channel].last_sample));
    else env.push(env.chan[channel].make_dump(env.chan[channel].draw_nsamp()));
    wait_idle(200);
    latency = env.last_output - env.first_present;
  endtask

  // lp_burst: every channel dumps and takes a marker in one block
  task automatic test_burst();
    longint lat_dump;
    longint lat_marker;
    longint latency;
    longint start;
    longint bound;
    longint interval_sum;
    int records;
    for (int c = 0; c < NUM_CHANNELS; c++) bring_up(c);
    env.min_dump_gap = 0;
    wait_idle();
    lone_latency(0, 1'b0, lat_dump);
    lone_latency(0, 1'b1, lat_marker);
    latency = lat_dump > lat_marker ? lat_dump : lat_marker;
    $display("[%0d] lone latency: dump %0d cycles, marker %0d cycles", env.cycle, lat_dump,
             lat_marker);
    for (int burst = 0; burst < 6; burst++) begin
      int accepted_before;
      wait_cycles(3000);

      // Put the whole block on the buses in one cycle
      records = 0;
      for (int slot = 0; slot < CHANNELS_PER_ENGINE; slot++) begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          lp_chan_stim ch;
          ch = env.chan[e * CHANNELS_PER_ENGINE + slot];
          case (burst)
            0, 2: begin
              env.push(ch.make_dump(ch.draw_nsamp()));
              env.push(ch.make_marker(ch.last_sample));
              records += 2;
            end
            1, 3: begin
              env.push(ch.make_marker(ch.last_sample + 100));
              env.push(ch.make_dump(ch.draw_nsamp()));
              records += 2;
            end
            4: begin
              env.push(ch.make_dump(ch.draw_nsamp()));
              records++;
            end
            default: begin
              env.push(ch.make_marker(ch.last_sample + 100));
              records++;
            end
          endcase
        end
      end
      accepted_before = env.accepted;
      env.max_interval = 0;
      env.first_accept = -1;
      env.first_present = -1;
      wait_idle(300);
      start = env.first_present;
      bound = start + 16 * records + latency;
      interval_sum = env.last_accept_any - env.first_accept;
      $display("[%0d] burst %0d (%s): %0d records accepted in %0d cycles, mean interval %.2f, worst %0d, last output at +%0d (bound %0d)",
               env.cycle, burst, burst < 4 ? "dumps and markers" : burst == 4 ? "dumps" : "markers",
               env.accepted - accepted_before,
               env.last_accept_any - env.first_accept + 1,
               real'(interval_sum) / real'(records - 1), env.max_interval,
               env.last_output - start, bound - start);
      if (env.accepted - accepted_before != records)
        env.error($sformatf("burst %0d: %0d of %0d records accepted", burst,
                            env.accepted - accepted_before, records));
      if (env.last_output > bound)
        env.error($sformatf("burst %0d: last output %0d cycles after the burst, bound %0d", burst,
                            env.last_output - start, bound - start));
      if (env.max_interval > env.interval_limit)
        env.error($sformatf("burst %0d: accept interval %0d", burst, env.max_interval));
    end
  endtask

  // The record of a lone pair carries the status of its dump
  task automatic check_lone_pair(int c);
    meas_rec_t mrec;
    lp_status_t stat;
    if (env.seen_rec[c].size() != 1 || env.seen_stat[c].size() == 0) begin
      env.error($sformatf("lone pair on channel %0d: %0d records and %0d status seen", c,
                          env.seen_rec[c].size(), env.seen_stat[c].size()));
    end else begin
      mrec = env.seen_rec[c].pop_front();
      stat = env.seen_stat[c][$];
      if (mrec.cn0 !== stat.cn0 || mrec.flags[FLAG_CODE_LOCK] !== stat.code_lock ||
          mrec.flags[FLAG_CARRIER_LOCK] !== stat.carrier_lock)
        env.error($sformatf("lone pair on channel %0d: record cn0 %0d, its dump cn0 %0d", c,
                            mrec.cn0, stat.cn0));
    end
    env.seen_rec[c].delete();
    while (env.seen_stat[c].size() > 1) void'(env.seen_stat[c].pop_front());
  endtask

  // lp_marker_behind_dump: the record reflects the dump just ahead of it
  task automatic test_marker_behind_dump();
    int cases;
    int lock_changes;
    int cn0_changes;
    cases = 0;
    lock_changes = 0;
    cn0_changes = 0;
    env.keep_seen = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bring_up(c);
      env.chan[c].bank[env.chan[c].gen[0]].lock_on = 8'd1;
      env.chan[c].bank[env.chan[c].gen[0]].lock_off = 8'd1;
      env.chan[c].bank[env.chan[c].gen[0]].avg_shift = 4'd0;

      // No window, so that a BPSK-R record goes out at once with the flags of the dump ahead
      env.chan[c].bank[env.chan[c].gen[0]].mon1_upper[23:16] = 8'd0;
      env.queue_bank(c, env.chan[c].gen[0]);
    end
    wait_idle();

    // Lone pairs first: nothing else on the buses
    for (int pair = 0; pair < 8; pair++) begin
      lp_chan_stim ch;
      longint dump_at;
      ch = env.chan[$urandom_range(0, NUM_CHANNELS - 1)];
      env.accepted_cycles.delete();
      env.push(ch.make_dump(ch.draw_nsamp()));
      env.push(ch.make_marker(ch.last_sample));
      while (env.accepted_cycles.size() < 2) @(posedge clk);
      dump_at = env.accepted_cycles.pop_front();
      $display("[%0d] lone pair on channel %0d: marker taken %0d cycles after its dump", env.cycle,
               ch.channel, env.accepted_cycles.pop_front() - dump_at);
      wait_idle();
      check_lone_pair(ch.channel);
    end

    for (int round = 0; round < 40; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        lp_chan_stim ch;
        ch = env.chan[c];
        if (!chance(30)) continue;
        // Swing the signal so that lock and C/N0 change from dump to dump
        ch.cn0_dbhz = chance(50) ? uniform(15.0, 25.0) : uniform(40.0, 55.0);
        ch.sat_percent = 20;
        env.push(ch.make_dump(ch.draw_nsamp()));
        env.push(ch.make_marker(ch.last_sample));
        if (chance(30)) env.push(ch.make_marker(ch.last_sample + $urandom_range(1, 200)));
      end
      wait_idle();

      // Every record must carry the status of the dump ahead of it
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        while (env.seen_rec[c].size() != 0) begin
          meas_rec_t mrec;
          lp_status_t stat;
          mrec = env.seen_rec[c].pop_front();
          if (env.seen_stat[c].size() == 0) begin
            env.error($sformatf("record of channel %0d without a status ahead of it", c));
            continue;
          end
          stat = env.seen_stat[c][$];
          cases++;
          if (mrec.cn0 !== stat.cn0 || mrec.flags[FLAG_CODE_LOCK] !== stat.code_lock ||
              mrec.flags[FLAG_CARRIER_LOCK] !== stat.carrier_lock)
            env.error($sformatf("record of channel %0d: cn0 %0d lock %0b%0b, dump ahead cn0 %0d lock %0b%0b",
                                c, mrec.cn0, mrec.flags[FLAG_CODE_LOCK],
                                mrec.flags[FLAG_CARRIER_LOCK], stat.cn0, stat.code_lock,
                                stat.carrier_lock));
          if (env.seen_stat[c].size() >= 2) begin
            if (stat.cn0 != env.seen_stat[c][$ - 1].cn0) cn0_changes++;
            if (stat.code_lock != env.seen_stat[c][$ - 1].code_lock) lock_changes++;
          end
        end
        while (env.seen_stat[c].size() > 1) void'(env.seen_stat[c].pop_front());
        env.seen_upd[c].delete();
      end
      env.accepted_cycles.delete();
      if (round % 10 == 9) progress($sformatf("round %0d", round + 1));
    end
    $display("marker behind dump: %0d records checked against the dump ahead, %0d with a new C/N0, %0d with a lock change",
             cases, cn0_changes, lock_changes);
    if (cases == 0 || cn0_changes == 0 || lock_changes == 0)
      env.error("marker behind dump: the cases did not change C/N0 and lock");
  endtask

  // lp_sessions: records of an ended session wait behind the event and are dropped
  task automatic test_sessions();
    int active[$];
    bit stopped [MAX_CHANNELS];
    int c;
    int dropped_before;
    int stale_records;
    for (int i = 0; i < 16; i++) begin
      c = $urandom_range(0, NUM_CHANNELS - 1);
      if (!(c inside {active})) active.push_back(c);
    end
    foreach (active[i]) begin
      bring_up(active[i]);
      stopped[active[i]] = 1'b0;
    end
    env.bubble_percent = 5;
    stale_records = 0;
    dropped_before = env.dropped;
    for (int round = 0; round < 60; round++) begin
      foreach (active[i]) begin
        c = active[i];

        // Records of a stopped channel reach an idle channel
        if (stopped[c]) begin
          if (chance(50)) begin
            env.start(c);
            env.chan[c].draw_signal();
            env.chan[c].started = 1'b0;
            stopped[c] = 1'b0;
          end else begin
            push_dump(c);
            stale_records++;
          end
          continue;
        end

        // Keep the streams busy so that records wait their turn
        push_dump(c);

        // Queue records of the running session, then end it behind them
        if (chance(20)) begin
          int n;
          n = $urandom_range(1, 3);
          for (int k = 0; k < n; k++) push_dump(c);
          stale_records += n;
          if (chance(30)) begin
            env.stop(c);
            stopped[c] = 1'b1;
          end else begin
            env.start(c);
            env.chan[c].draw_signal();
            env.chan[c].started = 1'b0;
          end
        end

        // Records that carry an older or a newer tag
        if (chance(8)) begin
          logic [7:0] tag;
          tag = env.chan[c].tag;
          env.chan[c].tag = tag + (chance(50) ? 8'd100 : -8'd1);
          push_dump(c);
          stale_records++;
          env.chan[c].tag = tag;
        end
      end
      wait_queued_below(40);
      if (round % 10 == 9) progress($sformatf("round %0d", round + 1));
    end
    wait_idle();
    $display("sessions: %0d records dropped, at least %0d expected", env.dropped - dropped_before,
             stale_records);
    if (env.dropped - dropped_before < stale_records)
      env.error($sformatf("sessions: only %0d records dropped, %0d stale at least",
                          env.dropped - dropped_before, stale_records));
  endtask

  // lp_generations: dumps of one generation run while the other bank is rewritten
  task automatic test_generations();
    int active[$];
    int c;
    int switches;
    for (int i = 0; i < 8; i++) begin
      c = $urandom_range(0, NUM_CHANNELS - 1);
      if (!(c inside {active})) active.push_back(c);
    end
    foreach (active[i]) bring_up(active[i]);
    env.bubble_percent = 5;
    switches = 0;
    for (int round = 0; round < 120; round++) begin
      foreach (active[i]) begin
        c = active[i];
        push_dump(c, 40);
        if (round % 6 == i % 6) begin
          next_generation(c);
          switches++;
        end
      end
      wait_queued_below(30);
      if (round % 20 == 19) progress($sformatf("round %0d", round + 1));
    end
    wait_idle();
    $display("generations: %0d switches", switches);
    if (switches < 40) env.error("generations: too few generation switches");
  endtask

  // lp_closed_loop: a behavioural engine turns the updates back into dumps, on L1 C/A and
  // on BPSK-R(10) at L5, whose aiding scale needs more than 16 bits
  task automatic test_closed_loop();
    int active[$];
    int dumps;
    real chip_hz [MAX_CHANNELS];
    real carrier_hz [MAX_CHANNELS];
    real worst_late;
    int locked;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 400;
    worst_late = 0.0;
    env.follow_updates = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) active.push_back(e * CHANNELS_PER_ENGINE + (e % 8));
    env.keep_seen = 1'b1;
    foreach (active[i]) begin
      lp_chan_stim ch;
      int c;
      c = active[i];
      ch = env.chan[c];
      bring_up(c);
      chip_hz[c] = i % 2 == 0 ? CHIP_HZ : CHIP_10_HZ;
      carrier_hz[c] = i % 2 == 0 ? CARRIER_HZ : L5_HZ;
      for (int b = 0; b < 2; b++) begin
        ch.bank[b].pilot = 1'b0;
        ch.bank[b].mode_word = 32'h0;
        ch.bank[b].aid_word = {8'h0, aiding_scale(chip_hz[c], carrier_hz[c])};
        ch.bank[b].code_nominal = 32'($rtoi(chip_hz[c] / SAMPLE_RATE * TWO_32));
        ch.bank[b].sig_thr = 8'd40;
        ch.bank[b].avg_shift = 4'd3;
        ch.bank[b].lock_on = 8'd5;
        ch.bank[b].lock_off = 8'd5;
        ch.bank[b].pli_thr = 16'd5000;
        ch.bank[b].wide = '{32'(coef(22370, 8)), 32'(coef(14316, 2)), 32'(coef(27962, 8)),
                            32'(coef(27737, 5)), 32'(coef(0, 0)), 32'(coef(16777, 9)),
                            32'(coef(0, 0))};
        ch.bank[b].track = '{32'(coef(17896, 5)), 32'(coef(14316, 0)), 32'(coef(22370, 8)),
                             32'(coef(17896, 3)), 32'(coef(0, 0)), 32'(coef(0, 0)),
                             32'(coef(0, 0))};
      end
      env.queue_bank(c, ch.gen[0]);
      ch.cn0_dbhz = 48.0;
      ch.input_power = 60.0;
      ch.half_spacing = 0.5;
      ch.sat_percent = 0;
      ch.edge_percent = 0;
      ch.nsamp_nominal = 38400;
      ch.code_error = (i % 2 == 0) ? 0.3 : -0.25;
      ch.phase_error = uniform(-0.5, 0.5);
      ch.freq_error = 0.0;
    end
    wait_idle();

    for (int k = 0; k < dumps; k++) begin
      foreach (active[i]) begin
        int c;
        lp_chan_stim ch;
        c = active[i];
        ch = env.chan[c];
        closed_loop_dump(ch, k == 0, 20.0 + 5.0 * i, 1000.0 * (i - 3), chip_hz[c], carrier_hz[c]);
      end
      wait_idle(0);
      if (env.verbose)
        $display("closed loop %0d: code error %.4f D %0d track %0b phase %.3f", k,
                 env.chan[active[1]].code_error, env.model.last.disc_code,
                 env.model.last.tracking_set, env.chan[active[1]].phase_error);
      if (k % 50 == 49 || k == dumps - 1) begin
        $display("[%0d] closed loop dump %0d:", env.cycle, k + 1);
        foreach (active[i]) begin
          int c;
          c = active[i];
          $display("  channel %2d code error %.4f chip, phase error %.3f cycle, freq error %.2f Hz, cn0 %.1f dB-Hz, lock %0b%0b",
                   c, env.chan[c].code_error, env.chan[c].phase_error,
                   env.chan[c].freq_error * SAMPLE_RATE, real'(env.model.cn0(c)) / 256.0,
                   env.model.code_lock(c), env.model.carrier_lock(c));
        end
      end
      if (k >= dumps - 50) begin
        foreach (active[i]) begin
          real err;
          err = env.chan[active[i]].code_error;
          if (err < 0.0) err = -err;
          if (err > worst_late) worst_late = err;
        end
      end
    end
    locked = 0;
    foreach (active[i]) if (env.model.carrier_lock(active[i])) locked++;
    $display("closed loop: worst code error over the last 50 dumps %.4f chip, %0d of %0d channels in carrier lock",
             worst_late, locked, active.size());
    if (worst_late > 0.05) env.error($sformatf("closed loop: code error %.4f chip", worst_late));
    if (locked != active.size()) env.error("closed loop: a channel did not reach carrier lock");
  endtask

  // Behavioural engine: integrate the true errors over one dump, then apply the update
  task automatic closed_loop_dump(lp_chan_stim ch, bit first, real doppler_error_hz, real doppler_hz,
                                 real chip_hz, real carrier_hz);
    longint unsigned start_sample;
    longint unsigned apply_sample;
    int nsamp;
    real code_rate_true;
    real carrier_rate_true;
    real code_rate_rep;
    real carrier_rate_rep;
    real sum_p_re;
    real sum_p_im;
    real sum_e;
    real sum_l;
    real sum_p;
    real seg;
    real noise_sd;
    real amplitude;
    real phasor_re;
    real phasor_im;
    dump_rec_t rec;
    int c;
    c = ch.channel;

    carrier_rate_true = doppler_hz / SAMPLE_RATE;
    code_rate_true = (chip_hz + doppler_hz * chip_hz / carrier_hz) / SAMPLE_RATE;
    if (first) begin
      ch.carrier_rate = 32'($rtoi((doppler_hz + doppler_error_hz) / SAMPLE_RATE * TWO_32));
      ch.code_rate = 32'($rtoi(chip_hz / SAMPLE_RATE * TWO_32));
      ch.last_dump = ch.last_sample;
      ch.started = 1'b1;
    end

    // The update of the previous dump applies two blocks after its epoch sample
    start_sample = ch.last_dump;
    nsamp = 38400;
    apply_sample = ((start_sample >> 9) + 2) << 9;
    sum_p_re = 0.0;
    sum_p_im = 0.0;
    sum_e = 0.0;
    sum_l = 0.0;
    sum_p = 0.0;
    for (int s = 0; s < 32; s++) begin
      longint unsigned at;
      real rate_rep_code;
      real rate_rep_carrier;
      at = start_sample + longint'(s) * (nsamp / 32);
      if (!first && at >= apply_sample && env.seen_upd[c].size() != 0) begin
        rate_rep_code = real'(env.seen_upd[c][$].code_rate) / TWO_32;
        rate_rep_carrier = real'(env.seen_upd[c][$].carrier_rate) / TWO_32;
      end else begin
        rate_rep_code = real'(ch.code_rate) / TWO_32;
        rate_rep_carrier = real'(ch.carrier_rate) / TWO_32;
      end
      seg = real'(nsamp / 32);
      ch.code_error += (code_rate_true - rate_rep_code) * seg / 2.0;
      ch.phase_error += (carrier_rate_true - rate_rep_carrier) * seg / 2.0;
      phasor_re = $cos(2.0 * PI * ch.phase_error) * seg;
      phasor_im = $sin(2.0 * PI * ch.phase_error) * seg;
      sum_p_re += triangle(ch.code_error) * phasor_re;
      sum_p_im += triangle(ch.code_error) * phasor_im;
      sum_e += triangle(ch.half_spacing - ch.code_error);
      sum_l += triangle(ch.half_spacing + ch.code_error);
      sum_p += triangle(ch.code_error);
      ch.code_error += (code_rate_true - rate_rep_code) * seg / 2.0;
      ch.phase_error += (carrier_rate_true - rate_rep_carrier) * seg / 2.0;
      ch.freq_error = carrier_rate_true - rate_rep_carrier;
    end
    ch.phase_error -= $floor(ch.phase_error + 0.5);
    if (!first && env.seen_upd[c].size() != 0) ch.follow(env.seen_upd[c][$]);

    // Dump with the mean errors of the integration
    noise_sd = $sqrt(real'(nsamp) * ch.input_power / 2.0 * TABLE_POWER);
    amplitude = $sqrt($pow(10.0, ch.cn0_dbhz / 10.0) * ch.input_power / SAMPLE_RATE) * TABLE_GAIN
                * real'(ch.data_sign);
    if ((start_sample / 38400) % 20 == 0 && chance(50)) ch.data_sign = -ch.data_sign;
    rec = '0;
    rec.kind = REC_DUMP;
    rec.channel = CHANNEL_W'(c);
    rec.session = ch.tag;
    rec.gen = ch.gen;
    ch.last_dump = start_sample + longint'(nsamp);
    ch.last_sample = ch.last_dump;
    rec.sample = SAMPLE_TAG_W'(ch.last_dump);
    rec.code_rate = ch.code_rate;
    rec.carrier_rate = ch.carrier_rate;
    rec.acc[CORR_P] = '{re: to_acc(amplitude * sum_p_re + noise_sd * gauss()),
                        im: to_acc(amplitude * sum_p_im + noise_sd * gauss())};
    phasor_re = sum_p_re / (sum_p == 0.0 ? 1.0 : sum_p);
    phasor_im = sum_p_im / (sum_p == 0.0 ? 1.0 : sum_p);
    rec.acc[CORR_E1] = '{re: to_acc(amplitude * sum_e * phasor_re + noise_sd * gauss()),
                         im: to_acc(amplitude * sum_e * phasor_im + noise_sd * gauss())};
    rec.acc[CORR_L1] = '{re: to_acc(amplitude * sum_l * phasor_re + noise_sd * gauss()),
                         im: to_acc(amplitude * sum_l * phasor_im + noise_sd * gauss())};
    rec.nsamp = NSAMP_W'(nsamp);
    rec.power_ref = POWER_W'($rtoi(512.0 * 256.0 * ch.input_power));
    env.push(rec);
  endtask

  `include "tb_lp_boc_tests.svh"
  `include "tb_lp_lock_tests.svh"
  `include "tb_lp_pullin.svh"
  `include "tb_lp_release_tests.svh"
  `include "tb_lp_monitor_tests.svh"

  // Test selection
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lp_basic";
    $display("tb_lp: test %s, %0d engines, VE and VL %s", test_name, NUM_ENGINES,
             VEVL_ENABLE != 0 ? "built" : "left out");
    wait (running_cycles);
    wait_cycles(100);
    case (test_name)
      "lp_basic": test_basic();
      "lp_back_to_back": begin
        env.min_dump_gap = 0;
        test_basic();
      end
      "lp_burst": test_burst();
      "lp_marker_behind_dump": test_marker_behind_dump();
      "lp_sessions": test_sessions();
      "lp_generations": test_generations();
      "lp_closed_loop": test_closed_loop();
      "lp_boc_basic": test_boc_basic();
      "lp_boc_side_peak": test_boc_side_peak();
      "lp_boc_recovery_fail": test_boc_recovery_fail();
      "lp_boc_release": test_boc_release();
      "lp_boc_release_overwrite": test_boc_release_overwrite();
      "lp_boc_burst": test_boc_burst();
      "lp_boc_random": test_boc_random();
      "lp_cycle_slip": test_cycle_slip();
      "lp_pullin": test_pullin();
      "lp_pullin_recommended": test_pullin_recommended();
      "lp_accuracy": test_accuracy();
      "lp_lock_time": test_lock_time();
      "lp_monitor_rates": test_monitor_rates();
      "lp_slip_rates": test_slip_rates();
      default: env.error($sformatf("unknown test %s", test_name));
    endcase
    wait_idle(200);
    progress("end");
    if (env.dumps_checked == 0 && env.records_checked == 0)
      env.error("nothing was checked");
    if (env.errors != 0) begin
      $display("TEST FAILED: %s, %0d mismatches", test_name, env.errors);
      $fatal(1, "mismatches");
    end

    // A run that only missed targets ends with $finish, because the closing line of $fatal would be a
    // failure line that no known-failing entry can tell apart. The runner fails it on these lines.
    if (env.misses.size() != 0)
      foreach (env.misses[i]) $display("TEST FAILED: %s, target missed: %s", test_name, env.misses[i]);
    else
      $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
