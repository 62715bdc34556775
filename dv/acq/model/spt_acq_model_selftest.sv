// Acquisition model self-test

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_acq_model_selftest;
  import spt_acq_pkg::*;
  import spt_acq_fft_model_pkg::*;
  import spt_acq_model_pkg::*;

  localparam int unsigned HALF_RATE = 32'h8000_0000;
  localparam int unsigned THIRD_RATE = 32'h5555_5556;
  localparam int unsigned PERIOD = 1024;
  localparam int unsigned LOG_PERIOD = 10;

  spt_acq_model model;
  int errors = 0;
  int checks = 0;
  int unsigned expected_model_errors = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      $display("MISMATCH %s: got %0d (%h), want %0d (%h)", what, got, got, want, want);
      errors++;
    end
  endtask

  task automatic group(input string name);
    $display("acq model selftest: %s (%0d checks so far, %0d errors)", name, checks, errors);
  endtask

  // Job with every field 0 but the code and size
  function automatic job_t base_job(input int bank, input int m, input int code_len,
                                    input logic [31:0] code_step, input bit padded,
                                    input int blocks, input int bin_total);
    job_t job;
    job = '0;
    job.tag = 16'hA5C3;
    job.bank = bank[0];
    job.m = 4'(m);
    job.code_len = 14'(code_len);
    job.code_step = code_step;
    job.log_n = 5'(LOG_PERIOD);
    job.padded = padded;
    job.blocks = 8'(blocks);
    job.bin_count = 10'(bin_total);
    job.scale_code = 16'h0155;
    job.scale_data = 16'h0155;
    job.scale_inv = 16'h03FF;
    job.mul_shift = 5'd7;
    job.pwr_shift = 4'd0;
    job.thr = 16'd512;
    job.excl = 8'd2;
    return job;
  endfunction

  // Two equal input samples give q = v + 1 at RATE = 2^31 and SHIFT = 2
  task automatic feed_sample(input int qi, input int qq);
    model.add_input(4'(qi - 1), 4'(qq - 1));
    model.add_input(4'(qi - 1), 4'(qq - 1));
  endtask

  // Random code of chip bits, one bit a chip
  function automatic void random_code(input int bank, input int chips, ref bit code[]);
    logic [31:0] word;
    code = new[chips];
    foreach (code[c]) code[c] = $urandom_range(1);
    for (int w = 0; w < (chips + 31) / 32; w++) begin
      word = '0;
      for (int b = 0; b < 32; b++)
        if (32 * w + b < chips) word[b] = code[32*w+b];
      model.write_code(bank, w, word);
    end
  endfunction

  // Resampler, requantizer and snapshot packing

  task automatic test_requantizer();
    bit clipped;
    int value;
    group("requantizer rounding and saturation");
    clipped = 0;
    value = spt_acq_model::requantize(2, 2, clipped);
    check("2 >> 2", value, 1);
    value = spt_acq_model::requantize(-2, 2, clipped);
    check("-2 >> 2", value, 0);
    value = spt_acq_model::requantize(-6, 2, clipped);
    check("-6 >> 2", value, -1);
    value = spt_acq_model::requantize(6, 2, clipped);
    check("6 >> 2", value, 2);
    value = spt_acq_model::requantize(-30, 2, clipped);
    check("-30 >> 2", value, -7);
    value = spt_acq_model::requantize(7, 0, clipped);
    check("7 >> 0", value, 7);
    value = spt_acq_model::requantize(-16, 1, clipped);
    check("-16 >> 1", value, -8);
    check("no clip so far", clipped, 0);
    value = spt_acq_model::requantize(16, 1, clipped);
    check("16 >> 1", value, 7);
    check("16 >> 1 clips", clipped, 1);
    clipped = 0;
    value = spt_acq_model::requantize(-18, 1, clipped);
    check("-18 >> 1", value, -8);
    check("-18 >> 1 clips", clipped, 1);
    clipped = 0;
    value = spt_acq_model::requantize(30, 2, clipped);
    check("30 >> 2", value, 7);
    check("30 >> 2 clips", clipped, 1);
    clipped = 0;
    value = spt_acq_model::requantize(480, 7, clipped);
    check("480 >> 7", value, 4);
    value = spt_acq_model::requantize(-480, 7, clipped);
    check("-480 >> 7", value, -4);
    check("480 >> 7 no clip", clipped, 0);
  endtask

  task automatic test_half_rate_packing();
    int pairs_i[16] = '{0, 1, 7, 7, -8, -8, 1, 2, 3, -1, 0, 0, 2, 0, -3, 0};
    int pairs_q[16] = '{-1, -2, 0, -1, 3, -4, -4, -5, -4, -1, -1, -1, 0, 2, 1, 1};
    int qi;
    int qq;
    group("resampler at RATE = 2^31 and snapshot packing");
    model.reset();
    foreach (pairs_i[k]) model.add_input(4'(pairs_i[k]), 4'(pairs_q[k]));
    check("sample count", model.sample_count(), 16);
    model.capture(0, 8, HALF_RATE, 0);
    model.snapshot_sample(0, qi, qq);
    check("output 0 I", qi, 4);
    check("output 0 Q", qq, -4);
    model.snapshot_sample(4, qi, qq);
    check("output 4 I", qi, 6);
    check("output 4 Q", qq, -8);
    check("word 0", model.snapshot_word(0), 32'h8708_07C4);
    check("word 1", model.snapshot_word(1), 32'h6C66_E286);
    check("word 2 undefined", model.snapshot_word_defined(2), 0);
    check("word 1 defined", model.snapshot_word_defined(1), 1);
    check("saturated outputs", model.capture_sat(), 3);
    check("snapshot length", model.snapshot_length(), 8);
  endtask

  task automatic test_slow_rates();
    int qi;
    int qq;
    group("resampler at RATE_MIN and at a third");
    model.reset();
    for (int k = 0; k < 64; k++) model.add_input(4'(7), 4'(-8));
    model.capture(0, 4, RATE_MIN, 7);
    for (int k = 0; k < 64; k++) model.add_input(4'(7), 4'(-8));
    model.snapshot_sample(0, qi, qq);
    check("32 full-scale inputs I", qi, 4);
    check("32 full-scale inputs Q", qq, -4);
    model.snapshot_sample(3, qi, qq);
    check("fourth output I", qi, 4);
    check("no saturation", model.capture_sat(), 0);

    // Three inputs an output: levels 1, 3, -1 then 5, 5, 5
    model.reset();
    for (int k = 0; k < 8; k++) begin
      model.add_input(4'(0), 4'(2));
      model.add_input(4'(1), 4'(2));
      model.add_input(4'(-1), 4'(2));
    end
    model.capture(0, 8, THIRD_RATE, 0);
    model.snapshot_sample(0, qi, qq);
    check("third-rate output 0 I", qi, 3);
    check("third-rate output 0 Q", qq, 7);
    model.snapshot_sample(7, qi, qq);
    check("third-rate output 7 I", qi, 3);
    check("third-rate saturation", model.capture_sat(), 8);
  endtask

  task automatic test_capture_restart();
    int qi;
    int qq;
    int vi[40];
    int vq[40];
    int sum_i;
    int sum_q;
    group("capture restart at its first sample");
    model.reset();
    foreach (vi[k]) begin
      vi[k] = (k % 4) - 2;
      vq[k] = 1 - (k % 3);
    end
    for (int k = 0; k < 5; k++) model.add_input(4'(vi[k]), 4'(vq[k]));
    model.capture(5, 12, HALF_RATE, 0);
    for (int k = 5; k < 40; k++) model.add_input(4'(vi[k]), 4'(vq[k]));
    for (int s = 0; s < 12; s++) begin
      model.snapshot_sample(s, qi, qq);
      sum_i = (2 * vi[5+2*s] + 1) + (2 * vi[6+2*s] + 1);
      sum_q = (2 * vq[5+2*s] + 1) + (2 * vq[6+2*s] + 1);
      check($sformatf("restarted output %0d I", s), qi, sum_i);
      check($sformatf("restarted output %0d Q", s), qq, sum_q);
    end
  endtask

  // Power windows

  task automatic test_power_windows();
    logic [31:0] mean;
    logic [31:0] count;
    group("input power windows");
    model.reset();
    model.set_rate(HALF_RATE);
    model.set_pwr_log(4);
    for (int k = 0; k < 30; k++) model.add_input(4'(0), 4'(0));
    model.power_windows(mean, count);
    check("15 outputs, no window", count, 0);
    model.add_input(4'(0), 4'(0));
    model.add_input(4'(0), 4'(0));
    model.power_windows(mean, count);
    check("first window count", count, 1);
    check("first window mean", mean, 8);
    model.pwr_restart();
    check("restart clears the count", model.pwr_count(), 0);
    check("restart keeps the mean", model.pwr_mean(), 8);
    for (int k = 0; k < 32; k++) model.add_input(4'(1), 4'(1));
    check("window after restart", model.pwr_mean(), 72);
    check("count after restart", model.pwr_count(), 1);

    // Restart discards the sum in progress: outputs (0,1), (3,4), (5,6) ...
    for (int order = 0; order < 2; order++) begin
      model.reset();
      model.set_rate(HALF_RATE);
      model.set_pwr_log(4);
      model.add_input(4'(0), 4'(0));
      model.add_input(4'(0), 4'(0));
      model.add_input(4'(7), 4'(7));
      if (order == 0) model.capture(3, 4, HALF_RATE, 0);
      for (int k = 0; k < 30; k++) model.add_input(4'(0), 4'(0));
      if (order == 1) model.capture(3, 4, HALF_RATE, 0);
      model.power_windows(mean, count);
      check($sformatf("restart window count, capture call %0d", order), count, 1);
      check($sformatf("restart window mean, capture call %0d", order), mean, 8);
    end
  endtask

  // Code banks and replica

  task automatic test_replica();
    job_t job;
    int values[];
    bit parity_error;
    logic [31:0] data;
    bit parity_ok;
    int bpsk[12] = '{-1, -1, 1, 1, -1, -1, -1, -1, 1, 1, -1, -1};
    int boc2[12] = '{-1, -1, 1, 1, 1, 1, -1, -1, -1, -1, 1, 1};
    int boc4[8] = '{-1, 1, -1, 1, 1, -1, 1, -1};
    int boc2_fast[6] = '{-1, 1, 1, -1, -1, 1};
    logic [63:0] beats[$];
    int unsigned model_errors;
    int chip_levels[5] = '{-1, 1, -1, -1, 1};
    group("code banks, parity and replica");
    model.reset();
    model.write_code(1, 0, 32'h0000_000D);
    model.code_word(1, 0, data, parity_ok);
    check("code word", data, 32'h0000_000D);
    check("code parity", parity_ok, 1);

    // BPSK, two samples a chip, CODE_LEN 5
    job = base_job(1, 0, 5, HALF_RATE, 1'b1, 1, 1);
    model.replica(job, values, parity_error);
    check("padded replica length", values.size(), 2 * PERIOD);
    foreach (bpsk[j]) check($sformatf("BPSK replica %0d", j), values[j], 1024 * bpsk[j]);
    for (int j = 0; j < PERIOD; j++)
      if (values[j] != 1024 * chip_levels[(j/2)%5])
        check($sformatf("BPSK replica %0d", j), values[j], 1024 * chip_levels[(j/2)%5]);
    for (int j = PERIOD; j < 2 * PERIOD; j++)
      if (values[j] != 0) check($sformatf("padding %0d", j), values[j], 0);
    check("no parity error", parity_error, 0);

    // Sine-BOC, four samples a chip
    job = base_job(1, 2, 5, 32'h4000_0000, 1'b0, 1, 1);
    model.replica(job, values, parity_error);
    check("plain replica length", values.size(), PERIOD);
    foreach (boc2[j]) check($sformatf("BOC M=2 replica %0d", j), values[j], 1024 * boc2[j]);
    job.m = 4;
    model.replica(job, values, parity_error);
    foreach (boc4[j]) check($sformatf("BOC M=4 replica %0d", j), values[j], 1024 * boc4[j]);
    job = base_job(1, 2, 5, HALF_RATE, 1'b0, 1, 1);
    model.replica(job, values, parity_error);
    foreach (boc2_fast[j])
      check($sformatf("BOC M=2 two samples a chip %0d", j), values[j], 1024 * boc2_fast[j]);

    // Inverted parity on a word the replica reads and on one it does not
    model.set_test_parity(1'b1);
    model.write_code(1, 5, 32'h1234_5678);
    model.set_test_parity(1'b0);
    model.code_word(1, 5, data, parity_ok);
    check("inverted parity read", parity_ok, 0);
    check("unused word, no job parity error", model.job_parity_error(job), 0);
    model.set_test_parity(1'b1);
    model.write_code(1, 0, 32'h0000_000D);
    model.set_test_parity(1'b0);
    check("used word, job parity error", model.job_parity_error(job), 1);

    // Summary of a parity job, and a cause that contradicts the code
    model.job_beats(job, 64'h77, 0, CAUSE_PARITY, beats);
    check("parity summary beats", beats.size(), 5);
    check("parity cause", beats[0][55:48], 2);
    check("parity best bin", beats[0][31:16], 16'hFFFF);
    check("parity bins", beats[0][15:0], 0);
    check("parity start", beats[1], 64'h77);
    check("parity code saturations not compared", spt_acq_model::summary_mask(4, CAUSE_PARITY),
          64'h0000_FFFF_FFFF_FFFF);
    check("cycles not compared", spt_acq_model::summary_mask(2, CAUSE_DONE),
          64'h0000_0000_FFFF_FFFF);
    model_errors = model.error_count;
    model.expect_errors = 1'b1;
    model.job_beats(job, 64'h77, 0, CAUSE_ABORTED, beats);
    model.expect_errors = 1'b0;
    check("ABORTED on a code with a parity error is flagged", model.error_count - model_errors, 1);
    expected_model_errors += 1;
  endtask

  // Search steps on their own

  task automatic test_wipe_and_offsets();
    int yi;
    int yq;
    group("wipe-off table and cell offsets");
    model.wipe(1, 0, 32'h0000_0000, yi, yq);
    check("wipe i=0 I", yi, 127);
    check("wipe i=0 Q", yq, -6);
    model.wipe(0, 1, 32'h03FF_FFFF, yi, yq);
    check("wipe i=0 of Q, I", yi, 6);
    check("wipe i=0 of Q, Q", yq, 127);
    model.wipe(1, 0, 32'h0400_0000, yi, yq);
    check("wipe i=1 I", yi, 126);
    check("wipe i=1 Q", yq, -19);
    model.wipe(2, -3, 32'h4000_0000, yi, yq);
    check("wipe i=16 I", yi, 2 * -6 + -3 * 127);
    check("wipe i=16 Q", yq, -3 * -6 - 2 * 127);
    model.wipe(-8, 7, 32'h8000_0000, yi, yq);
    check("wipe i=32 I", yi, -8 * -127 + 7 * -6);
    check("wipe i=32 Q", yq, 7 * -127 - -8 * -6);
    model.wipe(1, 0, 32'hC000_0000, yi, yq);
    check("wipe i=48 I", yi, 6);
    check("wipe i=48 Q", yq, 127);
    model.wipe(1, 0, 32'hFFFF_FFFF, yi, yq);
    check("wipe i=63 I", yi, 127);
    check("wipe i=63 Q", yq, 6);

    check("offset +1.5 k=1", spt_acq_model::cell_offset(1, 32'h0001_8000, PERIOD), 2);
    check("offset +1.5 k=2", spt_acq_model::cell_offset(2, 32'h0001_8000, PERIOD), 3);
    check("offset +1.5 k=3", spt_acq_model::cell_offset(3, 32'h0001_8000, PERIOD), 5);
    check("offset -1.5 k=1", spt_acq_model::cell_offset(1, 32'hFFFE_8000, PERIOD), PERIOD - 1);
    check("offset -1.5 k=2", spt_acq_model::cell_offset(2, 32'hFFFE_8000, PERIOD), PERIOD - 3);
    check("offset -1.5 k=3", spt_acq_model::cell_offset(3, 32'hFFFE_8000, PERIOD), PERIOD - 4);
    check("offset +0.5 k=1", spt_acq_model::cell_offset(1, 32'h0000_8000, PERIOD), 1);
    check("offset -0.5 k=1", spt_acq_model::cell_offset(1, 32'hFFFF_8000, PERIOD), 0);
    check("offset +2000 k=1", spt_acq_model::cell_offset(1, 32'h07D0_0000, PERIOD), 976);
    check("offset k=255", spt_acq_model::cell_offset(255, 32'h7FFF_FFFF, PERIOD),
          ((255 * 64'h7FFF_FFFF + 32768) >> 16) % PERIOD);
  endtask

  task automatic test_accumulate();
    longint unsigned cells[];
    longint unsigned power[];
    bit cell_saturated;
    group("accumulation and CELL_SAT");
    cells = new[PERIOD];
    power = new[PERIOD];
    foreach (power[t]) power[t] = t;
    cell_saturated = 0;
    spt_acq_model::accumulate(cells, power, 0, 32'h0001_8000, cell_saturated);
    check("block 0 writes lag 7", cells[7], 7);
    spt_acq_model::accumulate(cells, power, 1, 32'h0001_8000, cell_saturated);
    check("block 1 adds lag t into cell t - 2", cells[7], 7 + 9);
    check("block 1 wraps lag 1 into cell N - 1", cells[PERIOD-1], PERIOD - 1 + 1);
    check("no CELL_SAT", cell_saturated, 0);
    spt_acq_model::accumulate(cells, power, 0, 32'h0001_8000, cell_saturated);
    check("block 0 overwrites", cells[7], 7);

    // Sum of exactly 2^32 - 1 is not held, 2^32 is
    foreach (power[t]) power[t] = 64'h8000_0000;
    spt_acq_model::accumulate(cells, power, 0, 0, cell_saturated);
    foreach (power[t]) power[t] = 64'h7FFF_FFFF;
    spt_acq_model::accumulate(cells, power, 1, 0, cell_saturated);
    check("sum of 2^32 - 1", cells[3], 64'hFFFF_FFFF);
    check("2^32 - 1 does not set CELL_SAT", cell_saturated, 0);
    power[5] = 1;
    spt_acq_model::accumulate(cells, power, 2, 0, cell_saturated);
    check("held cell", cells[5], 64'hFFFF_FFFF);
    check("held cell sets CELL_SAT", cell_saturated, 1);
  endtask

  task automatic test_peak_search();
    longint unsigned cells[];
    bin_outcome_t outcome;
    group("peak search");
    cells = new[PERIOD];

    // Peak at 0 with left across the wrap
    foreach (cells[c]) cells[c] = 10;
    cells[0] = 500;
    cells[PERIOD-1] = 40;
    cells[1] = 30;
    cells[2] = 60;
    spt_acq_model::peak_search(cells, 2, 0, outcome);
    check("peak at 0", outcome.max_index, 0);
    check("peak at 0 max", outcome.max_value, 500);
    check("peak at 0 left", outcome.left, 40);
    check("peak at 0 right", outcome.right, 30);
    check("peak at 0 second", outcome.second_value, 60);
    check("peak at 0 second cell", outcome.second_index, 2);
    check("peak at 0 sum", outcome.sum, 10 * (PERIOD - 4) + 630);
    check("peak at 0 mean", outcome.mean, (10 * (PERIOD - 4) + 630) / PERIOD);

    // Peak at N - 1 with right across the wrap, excluded neighbour at distance 1
    foreach (cells[c]) cells[c] = 10;
    cells[PERIOD-1] = 700;
    cells[0] = 90;
    cells[PERIOD-2] = 80;
    cells[1] = 50;
    spt_acq_model::peak_search(cells, 2, 0, outcome);
    check("peak at N-1", outcome.max_index, PERIOD - 1);
    check("peak at N-1 right", outcome.right, 90);
    check("peak at N-1 left", outcome.left, 80);
    check("peak at N-1 second across the wrap", outcome.second_index, 1);
    check("peak at N-1 second", outcome.second_value, 50);

    // Exclusion across the wrap: distance 4 excluded, distance 5 taken, tie to the lowest cell
    foreach (cells[c]) cells[c] = 10;
    cells[2] = 1000;
    cells[PERIOD-2] = 900;
    cells[6] = 900;
    cells[PERIOD-3] = 800;
    cells[7] = 800;
    spt_acq_model::peak_search(cells, 5, 0, outcome);
    check("exclusion peak", outcome.max_index, 2);
    check("exclusion second value", outcome.second_value, 800);
    check("exclusion second cell", outcome.second_index, 7);
    spt_acq_model::peak_search(cells, 4, 0, outcome);
    check("EXCL 4 second cell", outcome.second_index, 6);
    check("EXCL 4 second value", outcome.second_value, 900);

    // Equal maxima: the lowest cell, and the other one is second
    foreach (cells[c]) cells[c] = 3;
    cells[10] = 77;
    cells[500] = 77;
    spt_acq_model::peak_search(cells, 255, 0, outcome);
    check("tie max cell", outcome.max_index, 10);
    check("tie second cell", outcome.second_index, 500);
    check("tie second value", outcome.second_value, 77);

    // All equal: max at 0, second at EXCL
    foreach (cells[c]) cells[c] = 9;
    spt_acq_model::peak_search(cells, 255, 0, outcome);
    check("flat max cell", outcome.max_index, 0);
    check("flat second cell", outcome.second_index, 255);

    // Threshold edge: 256 * 200 == 512 * 100
    foreach (cells[c]) cells[c] = 100;
    cells[33] = 200;
    spt_acq_model::peak_search(cells, 1, 512, outcome);
    check("edge mean", outcome.mean, 100);
    check("256 max == THR mean detects", outcome.detected, 1);
    spt_acq_model::peak_search(cells, 1, 513, outcome);
    check("one above the edge does not", outcome.detected, 0);
    spt_acq_model::peak_search(cells, 1, 0, outcome);
    check("THR 0 detects", outcome.detected, 1);

    // Largest cells: exact 48-bit sum
    foreach (cells[c]) cells[c] = 64'hFFFF_FFFF;
    spt_acq_model::peak_search(cells, 1, 16'hFFFF, outcome);
    check("full sum", outcome.sum, 64'hFFFF_FFFF * PERIOD);
    check("full mean", outcome.mean, 64'hFFFF_FFFF);
    check("full cells at THR 0xFFFF", outcome.detected, 0);
    spt_acq_model::peak_search(cells, 1, 256, outcome);
    check("full cells at THR 256", outcome.detected, 1);
    spt_acq_model::peak_search(cells, 1, 257, outcome);
    check("full cells at THR 257", outcome.detected, 0);
  endtask

  // Jobs on synthetic snapshots

  // Block k holds the replica delayed by delays[k] samples, times amplitude
  task automatic snapshot_of_code(input int blocks, ref int delays[], ref int replica_values[],
                                  input int amplitude, input int extra_samples);
    int sign;
    int length;
    longint unsigned start;
    start = model.sample_count();
    length = blocks * PERIOD + extra_samples;
    for (int g = 0; g < length; g++) begin
      sign = replica_values[((g % PERIOD) - delays[g/PERIOD%blocks] + PERIOD) % PERIOD] / 1024;
      feed_sample(amplitude * sign, 0);
    end
    model.capture(start, length, HALF_RATE, 2);
  endtask

  function automatic int beat_field(input logic [63:0] beat, input int high, input int low);
    return int'((beat >> low) & ((64'd1 << (high - low + 1)) - 1));
  endfunction

  task automatic test_code_jobs();
    bit code[];
    job_t job;
    int values[];
    int delays[];
    bit parity_error;
    logic [63:0] beats[$];
    longint unsigned cells[];
    bin_outcome_t outcome;
    longint unsigned drifted_max;
    int qi;
    int qq;

    group("job: code delayed by 137 samples, no Doppler");
    model.reset();
    for (int k = 0; k < 7; k++) model.add_input(4'(7), 4'(-8));
    random_code(0, 512, code);
    job = base_job(0, 0, 512, HALF_RATE, 1'b0, 1, 1);
    model.replica(job, values, parity_error);
    delays = new[1];
    delays[0] = 137;
    snapshot_of_code(1, delays, values, 3, 0);
    model.snapshot_sample(137, qi, qq);
    check("snapshot sample at the delay", qi, 3 * values[0] / 1024);
    model.bin_record(job, 0, beats);
    check("record beats", beats.size(), 5);
    check("peak cell", beat_field(beats[0], 15, 0), 137);
    check("record type", beat_field(beats[0], 63, 56), 1);
    check("record tag", beat_field(beats[0], 47, 32), 16'hA5C3);
    check("record bin", beat_field(beats[0], 31, 16), 0);
    check("record detected", beat_field(beats[0], 48, 48), 1);
    check("record Doppler word", beat_field(beats[1], 63, 32), 0);
    check("record second cell away from the peak",
          (beat_field(beats[4], 63, 48) > 138 || beat_field(beats[4], 63, 48) < 136), 1);
    model.bin_cells(job, 0, cells);
    check("cells", cells.size(), PERIOD);
    check("record max is cell 137", beat_field(beats[1], 31, 0), cells[137]);
    check("record left is cell 136", beat_field(beats[2], 63, 32), cells[136]);
    check("record right is cell 138", beat_field(beats[2], 31, 0), cells[138]);
    $display("  peak %0d, mean %0d, saturations fwd %0d mul %0d inv %0d, code %0d",
             cells[137], beat_field(beats[3], 31, 0), beat_field(beats[4], 47, 32),
             beat_field(beats[4], 31, 16), beat_field(beats[4], 15, 0), model.code_sat(job));

    group("job: zero-padded, code delayed by 1000 samples");
    delays[0] = 1000;
    snapshot_of_code(1, delays, values, 3, PERIOD);
    job.padded = 1'b1;
    job.scale_code = 16'h0555;
    job.scale_data = 16'h0555;
    job.scale_inv = 16'h07FF;
    model.bin_record(job, 0, beats);
    check("padded peak cell", beat_field(beats[0], 15, 0), 1000);

    group("job: K = 3 with a drift of +3 cells a block");
    delays = new[3];
    delays = '{400, 403, 406};
    snapshot_of_code(3, delays, values, 3, 0);
    job.padded = 1'b0;
    job.scale_code = 16'h0155;
    job.scale_data = 16'h0155;
    job.scale_inv = 16'h03FF;
    job.blocks = 3;
    job.drift0 = 32'h0003_0000;
    model.bin_record(job, 0, beats);
    check("drift +3 peak cell", beat_field(beats[0], 15, 0), 400);
    drifted_max = beat_field(beats[1], 31, 0);
    job.drift0 = 0;
    model.bin_cells(job, 0, cells);
    check("without the drift, cell 400 is lower", cells[400] < drifted_max, 1);

    group("job: K = 3 with a drift of -1.5 cells a block, bins of other drifts");
    delays = '{5, 4, 2};
    snapshot_of_code(3, delays, values, 3, 0);
    job.bin_count = 3;
    job.drift0 = 32'h0001_8000;
    job.drift_step = 32'hFFFE_8000;
    job.df = 32'h0000_0000;
    model.job_beats(job, 64'h1_2345_6789, -1, CAUSE_DONE, beats);
    check("job beats", beats.size(), 20);
    check("drift -1.5 peak cell", beat_field(beats[10], 15, 0), 5);
    check("summary best bin", beat_field(beats[15], 31, 16), 2);
    check("summary bins", beat_field(beats[15], 15, 0), 3);
    check("summary type", beat_field(beats[15], 63, 56), 2);
    check("summary cause", beat_field(beats[15], 55, 48), 0);
    check("summary tag", beat_field(beats[15], 47, 32), 16'hA5C3);
    check("summary start", beats[16], 64'h1_2345_6789);
    check("summary cycles", beat_field(beats[17], 63, 32), 0);
    check("summary max", beat_field(beats[17], 31, 0), beat_field(beats[11], 31, 0));
    check("summary mean", beat_field(beats[18], 63, 32), beat_field(beats[13], 31, 0));
    check("summary cell", beat_field(beats[18], 31, 16), 5);
    check("summary detected", beat_field(beats[18], 8, 8), 1);
    check("summary reserved", beat_field(beats[18], 15, 9) + beat_field(beats[18], 7, 0), 0);
    check("summary code saturations", beat_field(beats[19], 63, 48), model.code_sat(job));
    check("summary forward saturations",
          beat_field(beats[19], 47, 32),
          beat_field(beats[4], 47, 32) + beat_field(beats[9], 47, 32) +
          beat_field(beats[14], 47, 32));

    group("job: aborted after two bins, cancelled, parity");
    model.job_beats(job, 64'h1_2345_6789, 2, CAUSE_ABORTED, beats);
    check("aborted beats", beats.size(), 15);
    check("aborted cause", beat_field(beats[10], 55, 48), 1);
    check("aborted bins", beat_field(beats[10], 15, 0), 2);
    check("aborted best bin among the two", beat_field(beats[10], 31, 16) < 2, 1);
    model.job_beats(job, 64'h1_2345_6789, 0, CAUSE_CANCELLED, beats);
    check("cancelled beats", beats.size(), 5);
    check("cancelled best bin", beat_field(beats[0], 31, 16), 16'hFFFF);
    check("cancelled max", beats[2], 0);
    check("cancelled mean and cell", beats[3], 0);
    check("cancelled saturations", beats[4], 0);

    group("job: Doppler bins around a rotating code");
    model.reset();
    random_code(0, 512, code);
    job = base_job(0, 0, 512, HALF_RATE, 1'b0, 2, 5);
    model.replica(job, values, parity_error);
    for (int g = 0; g < 2 * PERIOD; g++) begin
      real angle;
      int sign;
      sign = values[((g % PERIOD) - 300 + PERIOD) % PERIOD] / 1024;
      angle = 6.283185307179586 * 3.0 * g / PERIOD;
      feed_sample(spt_acq_model::round_away(5.0 * sign * $cos(angle)),
                  spt_acq_model::round_away(5.0 * sign * $sin(angle)));
    end
    model.capture(0, 2 * PERIOD, HALF_RATE, 2);
    job.f0 = 32'h0040_0000;
    job.df = 32'h0040_0000;
    model.job_beats(job, 0, -1, CAUSE_DONE, beats);
    check("rotating code best bin", beat_field(beats[25], 31, 16), 2);
    check("rotating code cell", beat_field(beats[25], 31, 16) == 2 &&
          beat_field(beats[10], 15, 0) == 300, 1);
    check("bin 2 Doppler word", beat_field(beats[11], 63, 32), 32'h00C0_0000);
  endtask

  task automatic test_full_scale_saturation();
    bit code[];
    job_t job;
    logic [63:0] beats[$];
    group("full-scale blocks: forward saturations per bin and per job");
    model.reset();
    random_code(1, 512, code);
    for (int g = 0; g < 4 * PERIOD; g++) begin
      model.add_input(4'(7), 4'(7));
      model.add_input(4'(7), 4'(7));
    end
    model.capture(0, 4 * PERIOD, HALF_RATE, 0);
    check("every output saturated", model.capture_sat(), 4 * PERIOD);
    check("full-scale word", model.snapshot_word(17), 32'h7777_7777);

    // L / 32 - 1 = 31 clipped outputs a block on the DC path
    job = base_job(1, 0, 512, HALF_RATE, 1'b0, 4, 600);
    job.scale_data = 16'h0000;
    model.job_beats(job, 0, -1, CAUSE_DONE, beats);
    check("full-scale beats", beats.size(), 5 * 601);
    check("bin 0 forward saturations", beat_field(beats[4], 47, 32), 4 * 31);
    check("bin 599 forward saturations", beat_field(beats[5*599+4], 47, 32), 4 * 31);
    check("job forward saturations stop", beat_field(beats[5*600+4], 47, 32), 16'hFFFF);
    check("equal bins, best is bin 0", beat_field(beats[5*600], 31, 16), 0);
    job.bin_count = 2;
    model.job_beats(job, 0, -1, CAUSE_DONE, beats);
    check("two bins forward saturations", beat_field(beats[14], 47, 32), 2 * 4 * 31);
    job.scale_data = 16'h03FF;
    model.bin_record(job, 1, beats);
    check("halving every stage, no saturation", beat_field(beats[4], 47, 32), 0);
  endtask

  // Timing of one full search, with +full_search
  task automatic full_search();
    bit code[];
    job_t job;
    logic [63:0] beats[$];
    group("full search: 4092 chips, N = 16384 padded, K = 4, 81 bins");
    model.reset();
    random_code(0, 4092, code);
    for (int g = 0; g < 5 * 16384; g++) begin
      feed_sample($urandom_range(4) - 2, $urandom_range(4) - 2);
    end
    model.capture(0, 5 * 16384, HALF_RATE, 2);
    job = base_job(0, 2, 4092, 32'h3FF0_0000, 1'b1, 4, 81);
    job.log_n = 14;
    job.scale_code = 16'h5555;
    job.scale_data = 16'h5555;
    job.scale_inv = 16'h7FFF;
    job.df = 32'h0001_0000;
    model.job_beats(job, 0, -1, CAUSE_DONE, beats);
    check("full search beats", beats.size(), 5 * 82);
    $display("  best bin %0d", beat_field(beats[5*81], 31, 16));
  endtask

  initial begin
    model = new(PERIOD * 16, 131072);
    test_requantizer();
    test_half_rate_packing();
    test_slow_rates();
    test_capture_restart();
    test_power_windows();
    test_replica();
    test_wipe_and_offsets();
    test_accumulate();
    test_peak_search();
    test_code_jobs();
    test_full_scale_saturation();
    if ($test$plusargs("full_search")) full_search();
    check("model usage errors", model.error_count, expected_model_errors);
    $display("acq model selftest: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
