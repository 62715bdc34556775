// Full 4,092-chip search

class acq_test_full_4092 extends acq_test;
  function new(acq_env env);
    super.new(env, "full_4092");
    max_cycles = 30_000_000;
  endfunction

  task run();
    acq_job_cfg c;
    acq_sig s;
    acq_result r;
    longint unsigned at;
    int unsigned rate, truth_bin, target, best, around;
    int chip_cell, cell_truth;
    real doppler, fs, chip_rate, drift, drift_step;
    logic [63:0] want[$];

    rate = RATE_4096K;
    fs = INPUT_RATE * real'(rate) / TWO_POW_32;
    bring_up(1);

    // 81 bins of 125 Hz over +/-5 kHz, truth anywhere inside
    c = new_cfg(4092, 2, 14, 1'b1, 4, 81);
    c.code_step = 32'h3FF0_0000;
    c.mul_shift = 8;
    c.pwr_shift = 8;
    truth_bin = $urandom_range(3, 77);
    doppler = -5000.0 + 125.0 * real'(truth_bin) + 30.0 * (env.synth.rng.uniform() - 0.5);
    chip_cell = $urandom_range(0, 16383);

    // Code Doppler of the carrier: the period in outputs and its drift a block
    chip_rate = 1.023e6 * (1.0 + doppler / CARRIER_L1);
    drift = 4092.0 / chip_rate * fs - 16384.0;
    drift_step = -16384.0 * 125.0 / CARRIER_L1;
    env.synth.sigs.delete();
    at = env.accepted + 3000;
    s = add_scene(c, rate, at, chip_cell, drift, doppler, 45.0, 1, 3);
    capture_scene(c, rate, c.span(), s, at);
    c.df = doppler_word(125.0, rate);
    c.f0 = doppler_word(-5000.0, rate);
    c.drift_step = drift_word(drift_step);
    c.drift0 = drift_word(drift - drift_step * real'(truth_bin));
    cell_truth = truth_cell(s, env.sb.snap_start, rate, 16384);
    note($sformatf("truth: cell %0d, bin %0d (Doppler %0.1f Hz, drift %0.4f cells a block)", cell_truth, truth_bin,
                   doppler, drift));

    // Records are checked against the model on the bins around the truth only
    target = env.sb.summaries + 1;
    env.write_job(c);
    begin
      refuse_e cause;
      env.command(32'(1) << CMD_START, cause);
      check(cause == REFUSE_NONE, $sformatf("START refused: %s", cause.name()));
    end
    while (env.sb.summaries < target && env.cycle < max_cycles) begin
      env.wait_cycles(100_000);
      note($sformatf("%0d bin records so far", env.sb.bin_records));
    end
    check(env.sb.pending.size() == 1, "no summary of the full search");
    if (env.sb.pending.size() == 0) return;
    r = env.sb.pending.pop_front();
    check(r.cause == CAUSE_DONE && r.bin_total == 81, $sformatf("cause %0d, %0d bins", r.cause, r.bin_total));
    if (r.bin_total != 81) return;

    // Bins around the truth, bit for bit
    for (int b = int'(truth_bin) - 2; b <= int'(truth_bin) + 2; b++) begin
      want.delete();
      env.model.bin_record(c.to_job(), b, want);
      foreach (want[k]) begin
        check(want.size() == RECORD_BEATS, $sformatf("model gives %0d beats for bin %0d", want.size(), b));
        if (r.beats[5 * b + k] !== want[k])
          check(1'b0, $sformatf("bin %0d beat %0d: seen %016h, model %016h", b, k, r.beats[5 * b + k], want[k]));
      end
      note($sformatf("bin %0d checked against the model: max %0d at cell %0d", b, r.beats[5 * b + 1][31:0],
                     r.beats[5 * b][15:0]));
    end

    // Summary against its own records, the code FFT against the model
    best = 0;
    for (int b = 1; b < 81; b++) if (r.beats[5 * b + 1][31:0] > r.beats[5 * best + 1][31:0]) best = b;
    around = 5 * 81;
    check(r.beats[around][55:48] == 0 && r.beats[around][31:16] == best && r.beats[around][15:0] == 81,
          $sformatf("summary beat 0 %016h, best bin of the records %0d", r.beats[around], best));
    check(r.beats[around + 1] == env.sb.snap_start, $sformatf("summary CAP_START %0d", r.beats[around + 1]));
    check(r.beats[around + 2][31:0] == r.beats[5 * best + 1][31:0], "summary max differs from the best record");
    check(r.beats[around + 3][63:32] == r.beats[5 * best + 3][31:0], "summary mean differs from the best record");
    check(r.beats[around + 3][31:16] == r.beats[5 * best][15:0] && r.beats[around + 3][8] == r.beats[5 * best][48],
          "summary cell or DETECTED differs from the best record");
    check(r.beats[around + 4][63:48] == env.model.code_sat(c.to_job()),
          $sformatf("code FFT saturations %0d, model %0d", r.beats[around + 4][63:48], env.model.code_sat(c.to_job())));
    check(r.cycles <= longint'(81 * 4 + 1) * 32768 + 3 * 32768 + 2000, $sformatf("%0d cycles", r.cycles));

    // Truth
    note($sformatf("found cell %0d bin %0d, truth cell %0d bin %0d", r.best_cell, r.best_bin, cell_truth, truth_bin));
    check(env.sb.circular_distance(int'(r.best_cell), cell_truth, 16384) <= 1 &&
          int'(r.best_bin) - int'(truth_bin) <= 1 && int'(truth_bin) - int'(r.best_bin) <= 1,
          "the found cell or bin is off the truth");
    env.sb.expected.delete();
  endtask
endclass
