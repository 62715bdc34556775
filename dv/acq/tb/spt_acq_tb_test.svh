// Test base class and scene helpers

localparam int unsigned RATE_4096K = 32'h1B4E_81B5;

class acq_test;
  acq_env env;
  string  name;
  longint unsigned max_cycles;
  int unsigned tag_next;

  function new(acq_env env, string name);
    this.env = env;
    this.name = name;
    max_cycles = 5_000_000;
    tag_next = 16'h100 + $urandom_range(0, 16'h0EFF);
  endfunction

  virtual task run();
  endtask

  function void check(bit ok, string msg);
    env.sb.check(ok, {name, ": ", msg});
  endfunction

  function void note(string msg);
    $display("[cycle %0d] %s: %s", env.cycle, name, msg);
  endfunction

  // Leave reset with samples flowing every period cycles
  task bring_up(int unsigned period = 1);
    if ($value$plusargs("SAMPLE_PERIOD=%d", period)) note($sformatf("one sample every %0d cycles", period));
    env.sample_period = period;
    env.sample_on = 1'b1;
    env.mon.ready_percent = 100;
    env.reset_dut(8);
    env.wait_cycles(4);
  endtask

  function real input_per_output(int unsigned rate);
    return TWO_POW_32 / real'(rate);
  endfunction

  function int unsigned rate_for(real fs);
    return int'($floor(fs / INPUT_RATE * TWO_POW_32 + 0.5));
  endfunction

  // Requantizer shift that brings filtered noise to about two codes
  function int unsigned shift_for(int unsigned rate);
    real sigma;
    int unsigned s;
    sigma = NOISE_SIGMA_OUT * $sqrt(input_per_output(rate) * 9.6);
    s = 0;
    while (s < 7 && sigma / real'(1 << s) > 2.5) s++;
    return s;
  endfunction

  // Doppler word of a frequency at the acquisition rate
  function logic [31:0] doppler_word(real hz, int unsigned rate);
    real w;
    w = hz / (INPUT_RATE * real'(rate) / TWO_POW_32) * TWO_POW_32;
    return 32'(longint'($floor(w + 0.5)));
  endfunction

  function logic [31:0] drift_word(real cells);
    return 32'(longint'($floor(cells * 65536.0 + 0.5)));
  endfunction

  function acq_job_cfg new_cfg(int code_len, int boc_m, int log_n, bit padded, int blocks, int bin_count);
    acq_job_cfg c;
    c = new();
    c.code_len = 14'(code_len);
    c.m = 4'(boc_m);
    c.log_n = 4'(log_n);
    c.padded = padded;
    c.blocks = 8'(blocks);
    c.bin_count = 10'(bin_count);
    c.code_step = 32'(longint'($floor(real'(code_len) / real'(1 << log_n) * TWO_POW_32 + 0.5)));
    c.tag = 16'(tag_next++);
    c.bank = 1'b0;
    c.excl = 8'($urandom_range(2, 8));
    c.thr = 16'h0600;
    c.scale_code = 16'h5555;
    c.scale_data = 16'h5555;
    c.scale_inv = 16'h5555;
    c.mul_shift = padded ? 8 : 9;
    c.pwr_shift = 6;
    return c;
  endfunction

  // Main signal with chip 0 at output cell of a capture that starts at input sample at,
  // a period of N + drift outputs, and weaker signals and a multipath ray around it.
  // Chip 0 starts half an output into the cell: the replica holds the code at the
  // start of each sample and the resampler the mean over it, so the peak is centred
  // on the cell.
  function acq_sig add_scene(acq_job_cfg c, int unsigned rate, longint unsigned at, int chip_cell, real drift,
                             real doppler, real cn0, int data_periods, int others = 2, bit multipath = 1'b1);
    acq_sig s;
    real t, period;
    t = input_per_output(rate);
    period = real'(c.n()) + drift;
    s = env.synth.add_signal(c.code_len, c.m, real'(c.code_len) / (period * t),
                             real'(at) + (real'(chip_cell) + 0.5) * t, doppler, cn0, data_periods);
    if (multipath) begin
      s.mp_on = 1'b1;
      s.mp_delay = 0.5 + env.synth.rng.uniform();
      s.mp_amp = 0.2 + 0.2 * env.synth.rng.uniform();
      s.mp_phase = TWO_PI * env.synth.rng.uniform();
    end
    note($sformatf("main signal: %s, cell %0d, drift %0.3f", s.describe(), chip_cell, drift));
    for (int k = 0; k < others; k++) begin
      acq_sig o;
      o = env.synth.add_signal(c.code_len, c.m, real'(c.code_len) / (period * t), real'(at) +
                               env.synth.rng.uniform() * period * t, -5000.0 + 10000.0 * env.synth.rng.uniform(),
                               30.0 + 8.0 * env.synth.rng.uniform(), data_periods);
      note($sformatf("other signal: %s", o.describe()));
    end
    return s;
  endfunction

  // Bins of DF Hz with the truth Doppler in bin truth_bin, and the drift of the truth bin
  function void set_bins(acq_job_cfg c, int unsigned rate, real doppler, int truth_bin, real df_hz,
                         real drift = 0.0, real drift_step = 0.0);
    logic [31:0] w, dw;
    w = doppler_word(doppler, rate);
    dw = doppler_word(df_hz, rate);
    c.df = dw;
    c.f0 = w - 32'(truth_bin) * dw + 32'(int'($urandom_range(0, 64)) - 32);
    c.drift_step = drift_word(drift_step);
    c.drift0 = drift_word(drift) - 32'(truth_bin) * c.drift_step;
  endfunction

  // Truth cell of a signal in the capture that starts at input sample start
  function int truth_cell(acq_sig s, longint unsigned start, int unsigned rate, int unsigned n);
    real d;
    d = s.epoch_after(start);
    return int'(longint'($floor(d / input_per_output(rate))) % n);
  endfunction

  // Bring up, load the code, capture at a known count and return the main signal's truth
  task capture_scene(acq_job_cfg c, int unsigned rate, int unsigned len, acq_sig s, longint unsigned at);
    env.load_code(c.bank, s);
    env.capture(len, rate, shift_for(rate), 1'b1, at);
    check(env.sb.snap_start == at, $sformatf("timed capture: CAP_START %0d, want %0d", env.sb.snap_start, at));
  endtask

  // One job at a time; JOB_DONE and DETECT follow its summary
  task run_job(acq_job_cfg c, int truth_cell = -1, int truth_bin = 0, logic [3:0] causes = CAUSES_DONE);
    int unsigned target;
    logic [31:0] irq_bits;
    acq_result r;
    target = env.sb.summaries + 1;
    env.wr(REG_IRQ_STATUS, (32'(1) << IRQ_JOB_DONE) | (32'(1) << IRQ_DETECT));
    env.start_job(c, causes, truth_cell, truth_bin);
    env.wait_summaries(target);
    r = last_result();
    env.rd(REG_IRQ_STATUS, irq_bits);
    if (r != null && r.cfg != null && r.cfg.tag == c.tag)
      check(irq_bits[IRQ_JOB_DONE] && irq_bits[IRQ_DETECT] == r.beats[r.beats.size() - 2][8],
            $sformatf("IRQ_STATUS %08h after a summary with DETECTED %b", irq_bits, r.beats[r.beats.size() - 2][8]));
  endtask

  function acq_result last_result();
    if (env.sb.results.size() == 0) return null;
    return env.sb.results[env.sb.results.size() - 1];
  endfunction
endclass
