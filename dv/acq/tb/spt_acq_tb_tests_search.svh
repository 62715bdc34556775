// Search tests against the model and the truth

class acq_test_search extends acq_test;
  int unsigned rate;

  function new(acq_env env, string name);
    super.new(env, name);
    rate = RATE_MIN;
    max_cycles = 20_000_000;
  endfunction

  // One scene, one timed capture of len outputs and one job over it
  task scene_job(acq_job_cfg c, int chip_cell, real drift, real doppler, real cn0, int data_periods, int truth_bin,
                 real df_hz, bit check_truth = 1'b1, int unsigned len = 0, real drift_step = 0.0,
                 int others = 2);
    acq_sig s;
    longint unsigned at;
    int cell_truth;
    if (len == 0) len = c.span();
    env.synth.sigs.delete();
    at = env.accepted + 3000;
    s = add_scene(c, rate, at, chip_cell, drift, doppler, cn0, data_periods, others);
    capture_scene(c, rate, len, s, at);
    set_bins(c, rate, doppler, truth_bin, df_hz, drift, drift_step);
    cell_truth = truth_cell(s, env.sb.snap_start, rate, c.n());
    check(cell_truth == chip_cell % int'(c.n()), $sformatf("synthesizer puts chip 0 at cell %0d, want %0d", cell_truth, chip_cell));
    run_job(c, check_truth ? cell_truth : -1, truth_bin);
  endtask

  // Bins of the last job whose first record beat has a bit set in the model
  function int model_bins_with(acq_job_cfg c, int bit_index);
    logic [63:0] want[$];
    int count;
    env.model.job_beats(c.to_job(), env.sb.snap_start, c.bin_count, CAUSE_DONE, want);
    count = 0;
    for (int b = 0; b < int'(c.bin_count); b++) count += int'(want[RECORD_BEATS * b][bit_index]);
    return count;
  endfunction

  task run();
    acq_job_cfg c;
    int n;
    bring_up(1);
    n = env.n_max;
    case (name)
      "search_plain": begin
        // Plain mode, data sign on every period, chip 0 near the block edges
        for (int round = 0; round < 3; round++) begin
          int code_len;
          code_len = round == 0 ? 1023 : round == 1 ? 511 : 255;
          c = new_cfg(code_len, 0, 10, 1'b0, round == 0 ? 4 : $urandom_range(2, 4), $urandom_range(3, 7));
          scene_job(c, round == 1 ? 1024 - $urandom_range(1, 60) : $urandom_range(0, 60),
                    0.0, -4000.0 + 8000.0 * env.synth.rng.uniform(), 50.0, 1, $urandom_range(0, c.bin_count - 1), 1000.0);
        end
      end
      "search_padded": begin
        // Zero-padded mode with data signs anywhere in the block
        for (int round = 0; round < 3; round++) begin
          int code_len;
          code_len = round == 0 ? 1023 : round == 1 ? 511 : 341;
          c = new_cfg(code_len, 0, 10, 1'b1, round == 0 ? 4 : $urandom_range(2, 4), $urandom_range(3, 7));
          scene_job(c, $urandom_range(0, 1023), 0.0, -4000.0 + 8000.0 * env.synth.rng.uniform(), 50.0, 1,
                    $urandom_range(0, c.bin_count - 1), 1000.0);
        end
      end
      "search_boc": begin
        // Sine-BOC(1,1) against the truth, M = 4 and 12 bit for bit
        c = new_cfg(255, 2, 10, 1'b1, 2, 5);
        scene_job(c, $urandom_range(0, 1023), 0.0, 1500.0, 50.0, 1, 2, 1000.0);
        c = new_cfg(255, 4, 10, 1'b0, 2, 3);
        scene_job(c, $urandom_range(0, 1023), 0.0, -700.0, 48.0, 0, 1, 1000.0, 1'b0);
        c = new_cfg(127, 12, 10, 1'b0, 1, 3);
        scene_job(c, $urandom_range(0, 1023), 0.0, 300.0, 48.0, 0, 1, 1000.0, 1'b0);
      end
      "k_limit": begin
        // K of 1, and K at the snapshot's limit in both modes
        c = new_cfg(511, 0, 10, 1'b0, 1, 3);
        scene_job(c, $urandom_range(0, 40), 0.0, 2200.0, 50.0, 1, 1, 1000.0);
        c = new_cfg(511, 0, 10, 1'b0, env.snap_samples / 1024, 2);
        scene_job(c, $urandom_range(0, 40), 0.0, -1800.0, 48.0, 1, 1, 1000.0, 1'b1, env.snap_samples);
        c = new_cfg(511, 0, 10, 1'b1, env.snap_samples / 1024 - 1, 2);
        scene_job(c, $urandom_range(0, 1023), 0.0, 800.0, 45.0, 1, 0, 1000.0, 1'b1, env.snap_samples);
      end
      "doppler_bins": begin
        // Truth in bin 0 at a negative Doppler, in the last bin with a falling
        // grid, at 0 Hz in the middle of a grid through zero, and one bin
        c = new_cfg(511, 0, 10, 1'b0, 1, 9);
        scene_job(c, $urandom_range(0, 40), 0.0, -4700.0, 50.0, 0, 0, 500.0);
        c = new_cfg(511, 0, 10, 1'b0, 1, 9);
        scene_job(c, $urandom_range(0, 40), 0.0, -3100.0, 50.0, 0, 8, -750.0);
        c = new_cfg(511, 0, 10, 1'b1, 1, 11);
        scene_job(c, $urandom_range(0, 1023), 0.0, 0.0, 50.0, 1, 5, 1000.0);
        c = new_cfg(511, 0, 10, 1'b0, 2, 1);
        scene_job(c, $urandom_range(0, 40), 0.0, 3900.0, 50.0, 0, 0, 1000.0);

        // Doppler words across +/- fs/2, and the largest bin count, bit for bit
        c = new_cfg(511, 0, 10, 1'b1, 1, 6);
        scene_job(c, $urandom_range(0, 1023), 0.0, 2000.0, 50.0, 0, 2, 1000.0, 1'b0);
        c.f0 = 32'h7FD0_0000 + 32'($urandom_range(0, 255));
        c.df = 32'h0010_0000;
        c.tag = 16'(tag_next++);
        run_job(c);
        c = new_cfg(511, 0, 10, 1'b0, 1, 1023);
        c.f0 = 32'h8000_0000 - 32'(511) * 32'h0008_0000;
        c.df = 32'h0008_0000;
        run_job(c);
      end
      "peak_edges": begin
        // Peak at cell 0, at N - 1, and next to the wrap with a wide exclusion
        int cells[4];
        cells = '{0, 1023, 1, 1022};
        foreach (cells[k]) begin
          c = new_cfg(511, 0, 10, k % 2 == 1, 2, 3);
          c.excl = k < 2 ? 8'($urandom_range(1, 3)) : 8'(k == 2 ? 255 : 200);
          scene_job(c, cells[k], 0.0, 600.0, 50.0, 0, 1, 1000.0);
        end
      end
      "drift": begin
        // Drifts whose block offsets step across the seam between blocks. In the
        // plain mode the lags before chip 0 see the previous period d cells off,
        // so chip 0 is kept in the first half of the block there.
        real drifts[6];
        drifts = '{1.0, -1.0, 3.0, -2.5, 7.75, -13.0};
        foreach (drifts[k]) begin
          c = new_cfg(255, 0, 10, k % 2 == 1, k < 4 ? 4 : 3, 3);
          c.code_step = 32'(longint'($floor(255.0 / (1024.0 + drifts[k]) * TWO_POW_32 + 0.5)));
          scene_job(c, c.padded ? $urandom_range(0, 1023) : $urandom_range(30, 350), drifts[k], 1000.0, 50.0, 0, 1,
                    1000.0, 1'b1, 0,
                    k >= 4 ? 0.5 : 0.0);
        end

        // Peaks that move across the wrap of the cells in the last block. The
        // period is N + d, so a peak past the wrap lands d cells off (or, for a
        // positive drift, on no lag at all) and the truth is kept by the others.
        c = new_cfg(511, 0, 10, 1'b1, 4, 3);
        c.code_step = 32'(longint'($floor(511.0 / 1023.0 * TWO_POW_32 + 0.5)));
        scene_job(c, 2, -1.0, 1000.0, 50.0, 0, 1, 1000.0);
        c = new_cfg(511, 0, 10, 1'b1, 4, 3);
        c.code_step = 32'(longint'($floor(511.0 / 1025.0 * TWO_POW_32 + 0.5)));
        scene_job(c, 1021, 1.0, 1000.0, 50.0, 0, 1, 1000.0);
      end
      "saturation": begin
        // No scaling: every FFT saturates; then a CW jammer and a strong signal
        c = new_cfg(1023, 0, 10, 1'b0, 2, 2);
        c.scale_code = 0;
        c.scale_data = 0;
        c.scale_inv = 0;
        c.mul_shift = 0;
        scene_job(c, 100, 0.0, 500.0, 60.0, 0, 0, 1000.0, 1'b0);
        c = new_cfg(1023, 0, 10, 1'b1, 2, 3);
        c.scale_data = 16'h0005;
        c.mul_shift = 4;
        c.scale_inv = 16'h0001;
        env.synth.sigs.delete();
        begin
          acq_sig s;
          longint unsigned at;
          at = env.accepted + 3000;
          s = add_scene(c, rate, at, 300, 0.0, 900.0, 70.0, 0, 1);
          void'(env.synth.add_cw(950.0, 12.0));
          capture_scene(c, rate, c.span(), s, at);
          set_bins(c, rate, 900.0, 1, 1000.0);
          run_job(c);
        end
        foreach (env.sb.results[k]) begin
          acq_result r;
          logic [63:0] sums;
          r = env.sb.results[k];
          sums = r.beats[r.beats.size() - 1];
          note($sformatf("tag %04h saturations: code FFT %0d, forward FFT %0d, multiply %0d, inverse FFT %0d", r.cfg.tag,
                         sums[63:48], sums[47:32], sums[31:16], sums[15:0]));
          check(sums[47:32] != 0 && sums[15:0] != 0, "a saturating job counted no FFT saturation");
          if (k == 0) check(sums[63:48] != 0 && sums[31:16] != 0, "no code FFT or multiply saturation without scaling");
        end
      end
      "cell_saturation": begin
        // No scaling and no power shift, so four blocks fill the cells past their limit
        c = new_cfg(1023, 0, 10, 1'b0, 4, 2);
        c.scale_code = 0;
        c.scale_data = 0;
        c.scale_inv = 0;
        c.mul_shift = 0;
        c.pwr_shift = 0;
        scene_job(c, 100, 0.0, 500.0, 60.0, 0, 0, 1000.0, 1'b0);
        check(model_bins_with(c, 49) != 0, "the model gives no bin with CELL_SATURATED, the scene does not test it");
        note($sformatf("%0d of %0d bins with CELL_SATURATED in the model", model_bins_with(c, 49), c.bin_count));
      end
      "no_detect": begin
        // A threshold of 255.99 times the mean leaves DETECT low on the status and the pin
        env.wr(REG_IRQ_ENABLE, 32'(1) << IRQ_DETECT);
        c = new_cfg(511, 0, 10, 1'b0, 2, 3);
        c.thr = 16'hFFFF;
        scene_job(c, $urandom_range(0, 40), 0.0, 1000.0, 50.0, 0, 1, 1000.0, 1'b0);
        check(model_bins_with(c, 48) == 0, "the model detects a bin above the highest threshold");
        check(env.vif.irq === 1'b0, "irq high after a job that detected nothing, with DETECT enabled");

        // The same scene at the usual threshold raises DETECT
        c.thr = 16'h0600;
        c.tag = 16'(tag_next++);
        run_job(c, -1, 1);
        check(model_bins_with(c, 48) != 0, "the model detects no bin at the usual threshold");
        env.wait_cycles(4);
        check(env.vif.irq === 1'b1, "irq low after a job that detected a bin, with DETECT enabled");
        env.clear_irq();
        env.wr(REG_IRQ_ENABLE, 0);
      end
      "full_size": begin
        // Longest period of the default build, plain mode, against the model
        rate = RATE_4096K;
        c = new_cfg(10230, 0, $clog2(env.n_max), 1'b0, 1, 2);
        c.mul_shift = 8;
        c.pwr_shift = 8;
        scene_job(c, $urandom_range(0, 200), 0.0, 700.0, 45.0, 1, 1, 125.0);
      end
      default: check(1'b0, {"no search variant ", name});
    endcase
  endtask
endclass
