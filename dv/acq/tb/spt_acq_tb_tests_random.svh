// Constrained-random jobs against the model

class acq_job_random extends acq_job_cfg;
  int unsigned log_n_max;
  int unsigned snap_len;
  rand int     drift_cells;
  rand int     drift_step_cells;

  constraint c_size {
    log_n inside {[LOG_N_MIN:log_n_max]};
    blocks inside {[1:8]};
    bin_count inside {[1:10]};
    (padded ? (blocks + 1) : blocks) * (32'd1 << log_n) <= snap_len;
  }

  constraint c_code {
    m dist {0 := 4, 2 := 3, 4 := 1, 6 := 1, 8 := 1, 10 := 1, 12 := 1};
    code_len inside {[31:2047]};
    32'(code_len) < (32'd1 << log_n);
  }

  constraint c_detect {
    excl inside {[1:255]};
    mul_shift inside {[4:12]};
    pwr_shift inside {[2:10]};
    scale_code dist {16'h5555 := 2, 16'hAAAA := 1, [0:16'hFFFF] := 1};
    scale_data dist {16'h5555 := 2, 16'hAAAA := 1, [0:16'hFFFF] := 1};
    scale_inv dist {16'h5555 := 2, 16'hAAAA := 1, [0:16'hFFFF] := 1};
    drift_cells inside {[-20 * 65536:20 * 65536]};
    drift_step_cells inside {[-2 * 65536:2 * 65536]};
  }

  function void post_randomize();
    code_step = 32'(longint'($floor(real'(code_len) / real'(1 << log_n) * TWO_POW_32)) + $urandom_range(0, 4095));
    drift0 = 32'(drift_cells);
    drift_step = 32'(drift_step_cells);
  endfunction
endclass

class acq_test_random extends acq_test;
  function new(acq_env env);
    super.new(env, "random");
    max_cycles = 20_000_000;
  endfunction

  task run();
    int unsigned jobs;
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 8;
    bring_up(1);
    for (int k = 0; k < int'(jobs); k++) begin
      acq_job_random c;
      acq_sig s;
      longint unsigned at;
      int unsigned rate, len, target;
      c = new();
      c.log_n_max = $clog2(env.n_max);
      c.snap_len = env.snap_samples;
      if (!c.randomize()) begin
        check(1'b0, "job settings could not be randomized");
        return;
      end
      c.tag = 16'(tag_next++);
      c.bank = 1'($urandom_range(0, 1));
      c.f0 = $urandom;
      c.df = $urandom_range(0, 32'h0100_0000) - 32'h0080_0000;
      c.thr = 16'($urandom_range(256, 4096));

      // Random rate from 1.2 to 8 Msps, a snapshot at least as long as the job reads
      rate = $urandom_range(RATE_MIN, rate_for(8.0e6));
      len = c.span() + 4 * $urandom_range(0, (env.snap_samples - c.span()) / 4);
      env.synth.sigs.delete();
      at = env.accepted + 2000;
      s = add_scene(c, rate, at, $urandom_range(0, c.n() - 1), real'(c.drift_cells) / 65536.0,
                    -6000.0 + 12000.0 * env.synth.rng.uniform(), 30.0 + 20.0 * env.synth.rng.uniform(),
                    $urandom_range(0, 2), $urandom_range(1, 3), 1'($urandom_range(0, 1)));
      env.load_code(c.bank, s);
      env.capture(len, rate, $urandom_range(0, 7), 1'b1, at);

      // Random backpressure on some jobs
      env.mon.ready_percent = $urandom_range(0, 1) ? 100 : $urandom_range(10, 90);
      note($sformatf("job %0d of %0d: stream ready %0d%%", k + 1, jobs, env.mon.ready_percent));
      target = env.sb.summaries + 1;
      env.start_job(c, CAUSES_DONE);
      env.wait_summaries(target);
    end
  endtask
endclass
