// Held-record release tests of the loop-processor testbench

  // Wait until every record of the given channels has been taken by the loop processor
  task automatic wait_channels_taken(int channels[$]);
    bit waiting;
    do begin
      waiting = 1'b0;
      foreach (channels[i]) begin
        int e;
        e = channels[i] / CHANNELS_PER_ENGINE;
        if (env.presented[e] && int'(env.presented_rec[e].channel) == channels[i]) waiting = 1'b1;
        for (int k = 0; k < env.stream[e].size(); k++)
          if (int'(env.stream[e][k].channel) == channels[i]) waiting = 1'b1;
        if (env.pending_sess[channels[i]] != 0) waiting = 1'b1;
      end
      if (waiting) @(posedge clk);
    end while (waiting);
  endtask

  // Record release as the spec gives it, kept apart from the model: one record per
  // accepted marker, in order, early ones with the side-peak flag
  class release_book;
    int                      window;
    byte                     kinds[$];
    logic [SAMPLE_TAG_W-1:0] marker_samples[$];
    int                      session_index[$];
    logic [SAMPLE_TAG_W-1:0] samples[$];
    bit                      early[$];
    bit                      optional[$];
    longint                  gap[$];

    function new(int window);
      this.window = window;
    endfunction

    function void marker(logic [SAMPLE_TAG_W-1:0] sample);
      kinds.push_back("M");
      marker_samples.push_back(sample);
    endfunction

    function void dump();
      kinds.push_back("D");
    endfunction

    // Session event with its place among the channel's session events
    function void session(int index);
      kinds.push_back("S");
      session_index.push_back(index);
    endfunction

    // Expected records. A marker taken less than race_cycles before a session event may be
    // dropped by it, so it may give a record or none.
    function void expect_records(int c, lp_env env, bit race);
      bit held;
      logic [SAMPLE_TAG_W-1:0] held_sample;
      bit held_optional;
      longint held_gap;
      int held_seen;
      int m;
      int sess;
      samples.delete();
      early.delete();
      optional.delete();
      gap.delete();
      held = 1'b0;
      m = 0;
      sess = 0;
      foreach (kinds[k]) begin
        case (kinds[k])
          "M": begin
            bit maybe;
            longint taken;
            longint distance;
            string key;
            key = $sformatf("%0d:%h", c, marker_samples[m]);
            maybe = 1'b0;
            distance = -1;
            if (race && env.marker_taken_at.exists(key)) begin
              taken = env.marker_taken_at[key];
              for (int j = k + 1; j < kinds.size(); j++) begin
                if (kinds[j] == "S") begin
                  int index;
                  index = session_index[sess];
                  if (index < env.session_at[c].size()) begin
                    distance = env.session_at[c][index] - taken;
                    maybe = distance < env.race_cycles;
                  end
                  break;
                end
              end
            end
            if (held) put(held_sample, 1'b1, held_optional, held_gap);
            held = 1'b0;
            if (window == 0) begin
              put(marker_samples[m], 1'b0, maybe, distance);
            end else begin
              held = 1'b1;
              held_sample = marker_samples[m];
              held_optional = maybe;
              held_gap = distance;
              held_seen = 0;
            end
            m++;
          end
          "D": begin
            if (held) begin
              held_seen++;
              if (held_seen == window) begin
                put(held_sample, 1'b0, held_optional, held_gap);
                held = 1'b0;
              end
            end
          end
          default: begin
            if (held) put(held_sample, 1'b1, held_optional, held_gap);
            held = 1'b0;
            sess++;
          end
        endcase
      end
    endfunction

    function void put(logic [SAMPLE_TAG_W-1:0] sample, bit is_early, bit is_optional, longint distance);
      samples.push_back(sample);
      early.push_back(is_early);
      optional.push_back(is_optional);
      gap.push_back(distance);
    endfunction
  endclass

  // Failures of the record count, shown beyond the scoreboard's limit
  int release_messages;

  function automatic void release_error(string text);
    env.errors++;
    if (release_messages < 40) $display("[%0d] RELEASE MISMATCH %s", env.cycle, text);
    release_messages++;
  endfunction

  // Markers taken shortly before a session event: how many gave a record, by distance
  int     optional_seen;
  int     optional_missing;
  longint nearest_seen;
  longint farthest_missing;

  function automatic void note_optional(longint distance, bit seen);
    if (seen) begin
      optional_seen++;
      if (nearest_seen < 0 || distance < nearest_seen) nearest_seen = distance;
    end else begin
      optional_missing++;
      if (distance > farthest_missing) farthest_missing = distance;
    end
  endfunction

  // Marker a little after the channel's last record, before its next dump
  function automatic dump_rec_t release_marker(int c);
    return env.chan[c].make_marker(env.chan[c].last_sample + longint'($urandom_range(1, 3000)));
  endfunction

  // lp_boc_release_overwrite: markers, session events and stale records around a held record.
  // Steps: M marker, D dump, S new session, P stop, X marker of a stale session or an idle channel.
  task automatic test_boc_release_overwrite();
    string scenarios[$] = '{"MMDDDD", "MDMDDDD", "MSMDDDDDD", "MSXMDDDDDD", "MMMDDDD",
                            "SMMDDDDDD", "MDDDDSMDDDDDD", "MSSMDDDDDD", "MPXSMDDDDDD",
                            "MDSMDDDDDD", "MDDMMDDDD", "MMSMDDDDDD", "MMSDDDDDD",
                            "MDMSMDDDDDD", "MMPXSMDDDDDD"};
    int tested[$];
    int background[$];
    boc_plan plans[$];
    release_book books[MAX_CHANNELS];
    int passes;
    bit busy;
    bit race;
    bit aligned;
    int race_min;
    int race_max;
    int lost;
    int extra;
    int order;
    int flag;
    int counts[string];
    if (!$value$plusargs("passes=%d", passes)) passes = 2 * scenarios.size();
    busy = $test$plusargs("busy") || $test$plusargs("race");
    race = $test$plusargs("race");

    // Every channel on the same step, so that session events come in a burst
    aligned = $test$plusargs("aligned");

    if (!$value$plusargs("race_min=%d", race_min)) race_min = 0;
    if (!$value$plusargs("race_max=%d", race_max)) race_max = 200;
    boc_prepare();
    boc_open_loop = 1'b1;

    // Half the channels run the scenarios, the other half keep the buses busy
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      boc_plan plan;
      plan = new(2, 0.2);
      boc_recommended(plan);
      plan.kappa_step = 16;
      plan.wait_dumps = 255;
      if (c % CHANNELS_PER_ENGINE < CHANNELS_PER_ENGINE / 2) begin
        plan.window = tested.size() % 4;
        tested.push_back(c);
      end else begin
        background.push_back(c);
      end
      plans.push_back(plan);
    end
    load_shapes(plans);

    // Open loops keep the carrier phase error of the start, so keep it inside PLI_THR. Sine-BOC
    // lock is reported only once carrier lock has armed the channel.
    foreach (plans[c]) boc_start(c, plans[c], 45.0, doppler_draw(), 0.0, uniform(-0.04, 0.04), 0.0);
    $display("release overwrite: %0d channels with WINDOW 0 to 3 run %0d scenarios, %0d channels of background, %s",
             tested.size(), scenarios.size(), background.size(),
             race ? "steps back to back, session events close behind records" :
             busy ? "steps back to back" : "outputs drained between steps");
    wait_idle();

    // Lock every channel first, after settling
    for (int k = 0; k < plans[0].settle + 12; k++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) boc_push_drawn(c);
      wait_idle(0);
    end
    foreach (tested[i]) begin
      env.seen_rec[tested[i]].delete();
      if (!env.model.code_lock(tested[i]))
        env.error($sformatf("release overwrite: channel %0d not locked before the scenarios", tested[i]));
    end

    lost = 0;
    extra = 0;
    order = 0;
    flag = 0;
    optional_seen = 0;
    optional_missing = 0;
    nearest_seen = -1;
    farthest_missing = -1;
    release_messages = 0;
    for (int pass = 0; pass < passes; pass++) begin
      string plan_of [MAX_CHANNELS];
      int steps;
      steps = 0;
      foreach (tested[i]) begin
        int c;
        c = tested[i];
        plan_of[c] = scenarios[(aligned ? pass : i + pass) % scenarios.size()];
        if (plan_of[c].len() > steps) steps = plan_of[c].len();
        books[c] = new(plans[c].window);
        counts[plan_of[c]] = counts.exists(plan_of[c]) ? counts[plan_of[c]] + 1 : 1;
      end

      // One step of every scenario a round; short scenarios pad with dumps
      for (int s = 0; s < steps; s++) begin
        // Let a session event follow the channel's last record by race_min to race_max cycles
        // (0 to 200), while that record may still be inside the loop processor
        if (race) env.guard_cycles = $urandom_range(race_min, race_max);
        foreach (tested[i]) begin
          int c;
          byte step;
          dump_rec_t rec;
          c = tested[i];
          step = s < plan_of[c].len() ? plan_of[c][s] : "D";
          case (step)
            "M": begin
              rec = release_marker(c);
              env.push(rec);
              books[c].marker(rec.sample);
            end
            "D": begin
              boc_push_drawn(c);
              books[c].dump();
            end
            "S", "P": begin
              books[c].session(env.session_at[c].size() + env.pending_sess[c]);
              if (step == "S") env.start(c);
              else env.stop(c);
            end
            default: begin
              rec = release_marker(c);
              if (env.chan[c].running) rec.session = rec.session - 8'd1;
              env.push(rec);
            end
          endcase
        end

        // Background: dumps and markers of the other channels on every engine
        foreach (background[i]) begin
          int c;
          c = background[i];
          boc_push_drawn(c);
          if (chance(30)) env.push(release_marker(c));
          if (busy) repeat ($urandom_range(0, 3)) env.push(release_marker(c));
        end
        if (busy) wait_channels_taken(tested);
        else wait_idle(0);
      end
      wait_idle();

      // Every accepted marker of a current session gives exactly one record, in order
      foreach (tested[i]) begin
        int c;
        int n;
        c = tested[i];
        books[c].expect_records(c, env, race);
        n = 0;
        while (env.seen_rec[c].size() != 0) begin
          meas_rec_t mrec;
          string where;
          mrec = env.seen_rec[c].pop_front();
          where = $sformatf("channel %0d (WINDOW %0d, %s)", c, books[c].window, plan_of[c]);
          while (n < books[c].samples.size() && books[c].optional[n]
                 && mrec.sample !== books[c].samples[n]) begin
            note_optional(books[c].gap[n], 1'b0);
            n++;
          end
          if (n >= books[c].samples.size()) begin
            extra++;
            release_error($sformatf("%s: record of sample %h beyond the %0d expected", where,
                                    mrec.sample, books[c].samples.size()));
            continue;
          end
          if (mrec.sample !== books[c].samples[n]) begin
            order++;
            release_error($sformatf("%s: record %0d has sample %h, expected %h", where, n,
                                    mrec.sample, books[c].samples[n]));
          end else if (!race && books[c].early[n] && !mrec.flags[FLAG_SIDE_PEAK]) begin
            flag++;
            release_error($sformatf("%s: record %0d released early without the side-peak flag",
                                    where, n));
          end
          if (books[c].optional[n]) note_optional(books[c].gap[n], 1'b1);
          n++;
        end
        for (; n < books[c].samples.size(); n++) begin
          if (books[c].optional[n]) begin
            note_optional(books[c].gap[n], 1'b0);
          end else begin
            lost++;
            release_error($sformatf("channel %0d (WINDOW %0d, %s): no record of sample %h", c,
                                    books[c].window, plan_of[c], books[c].samples[n]));
          end
        end
        env.seen_upd[c].delete();
        env.seen_stat[c].delete();
      end
      foreach (background[i]) begin
        env.seen_rec[background[i]].delete();
        env.seen_upd[background[i]].delete();
        env.seen_stat[background[i]].delete();
      end
      if (pass % 5 == 4) progress($sformatf("release overwrite pass %0d", pass + 1));
    end

    foreach (counts[name]) $display("  scenario %s ran %0d times", name, counts[name]);
    $display("release overwrite: %0d released after the window, %0d early (%0d before any window dump); %0d records lost, %0d extra, %0d out of order, %0d early without the side-peak flag; markers taken less than %0d cycles before a session event: %0d gave a record (the nearest %0d cycles before), %0d none (the farthest %0d cycles before)",
             env.model.releases_window, env.model.releases_early, env.model.releases_before_dump,
             lost, extra, order, flag, env.race_cycles, optional_seen, nearest_seen,
             optional_missing, farthest_missing);
    if (env.model.releases_early < passes || env.model.releases_window < passes)
      env.error("release overwrite: too few early or window releases");
  endtask
