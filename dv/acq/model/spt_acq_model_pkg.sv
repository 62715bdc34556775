// Acquisition engine reference model

package spt_acq_model_pkg;
  import spt_acq_pkg::*;
  import spt_acq_fft_model_pkg::*;

  localparam logic [31:0] RATE_RESET = 32'h1B4E_81B5;
  localparam int unsigned PWR_LOG_RESET = 10;
  localparam longint unsigned CELL_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam int unsigned SAT_COUNT_MAX = 32'h0000_FFFF;
  localparam int unsigned CAP_SAT_MAX = 32'hFFFF_FFFF;
  localparam int unsigned NO_BIN = 32'h0000_FFFF;
  localparam int WIPE_STEPS = 64;
  localparam real WIPE_AMPLITUDE = 127.0;
  localparam real TWO_PI = 6.283185307179586476925;

  typedef enum int {
    EVENT_RATE,
    EVENT_RESTART,
    EVENT_PWR_RESTART,
    EVENT_PWR_LOG
  } stream_event_e;

  // Register write or command at an input position
  typedef struct {
    longint unsigned position;
    stream_event_e   kind;
    int unsigned     value;
  } stream_event_t;

  // One bin after its last block
  typedef struct {
    longint unsigned max_value;
    int unsigned     max_index;
    longint unsigned left;
    longint unsigned right;
    longint unsigned second_value;
    int unsigned     second_index;
    longint unsigned sum;
    longint unsigned mean;
    bit              detected;
    bit              cell_saturated;
    int unsigned     sat_fwd;
    int unsigned     sat_mul;
    int unsigned     sat_inv;
  } bin_outcome_t;

  // Code spectrum of one replica
  class spt_acq_code_spectrum;
    cplx_t       spectrum[];
    int unsigned saturations;
    bit          parity_error;
    int          bank;
  endclass

  class spt_acq_model;
    int unsigned n_max;
    int unsigned snap_samples;

    // Input history, one {Q, I} byte a sample
    protected logic [7:0] history[$];

    // Rate writes, restarts and PWR_LOG writes in position order
    protected stream_event_t events[$];

    // Free-running resampler and power window
    protected longint unsigned power_position;
    protected int power_next_event;
    protected logic [31:0] power_rate;
    protected logic [31:0] power_phase;
    protected int power_sum_i;
    protected int power_sum_q;
    protected int unsigned power_log;
    protected longint unsigned power_accumulator;
    protected longint unsigned power_outputs;
    protected logic [31:0] power_mean_value;
    protected logic [31:0] power_count_value;

    // Snapshot of the last capture
    protected bit snapshot_defined;
    protected bit snapshot_ready;
    protected longint unsigned snap_start;
    protected int unsigned snap_length;
    protected logic [31:0] snap_rate;
    protected int unsigned snap_shift;
    protected logic [7:0] snapshot[];
    protected int unsigned snap_saturated;
    protected int unsigned snap_generation;

    // Code banks with their stored parity
    protected logic [31:0] code_data[CODE_BANKS][CODE_WORDS];
    protected bit code_parity_bit[CODE_BANKS][CODE_WORDS];
    protected bit code_defined[CODE_BANKS][CODE_WORDS];
    protected int unsigned bank_generation[CODE_BANKS];
    protected bit parity_invert;

    // Usage errors, counted so that a testbench can fail on them
    int unsigned error_count;
    bit expect_errors;

    // Wipe-off table
    protected int wipe_cos[WIPE_STEPS];
    protected int wipe_sin[WIPE_STEPS];

    // Caches
    protected spt_acq_code_spectrum code_cache[string];
    protected string pinned_code[string];
    protected bin_outcome_t bin_cache[string];
    protected string last_cells_key;
    protected longint unsigned last_cells[];

    function new(int unsigned n_max = 32768, int unsigned snap_samples = 131072);
      this.n_max = n_max;
      this.snap_samples = snap_samples;
      for (int i = 0; i < WIPE_STEPS; i++) begin
        wipe_cos[i] = round_away(WIPE_AMPLITUDE * $cos(TWO_PI * (i + 0.5) / WIPE_STEPS));
        wipe_sin[i] = round_away(WIPE_AMPLITUDE * $sin(TWO_PI * (i + 0.5) / WIPE_STEPS));
      end
      for (int bank = 0; bank < CODE_BANKS; bank++) begin
        bank_generation[bank] = 0;
        for (int word = 0; word < CODE_WORDS; word++) begin
          code_data[bank][word] = '0;
          code_parity_bit[bank][word] = 1'b0;
          code_defined[bank][word] = 1'b0;
        end
      end
      snap_generation = 0;
      error_count = 0;
      expect_errors = 1'b0;
      reset();
    endfunction

    function void report_error(string message);
      error_count++;
      if (expect_errors) $display("acq model: expected error: %s", message);
      else $error("acq model: %s", message);
    endfunction

    // Arithmetic helpers

    static function int round_away(input real value);
      if (value >= 0.0) return int'($floor(value + 0.5));
      return -int'($floor(-value + 0.5));
    endfunction

    static function int signed4(input logic [3:0] code);
      return code[3] ? int'(code) - 16 : int'(code);
    endfunction

    static function int level(input logic [3:0] code);
      return 2 * signed4(code) + 1;
    endfunction

    // Round half up, shift and clip to 4 bits
    static function int requantize(input int sum, input int unsigned shift, inout bit clipped);
      int rounded;
      int shift_amount;
      shift_amount = int'(shift);
      rounded = (shift_amount > 0) ? sum + (1 <<< (shift_amount - 1)) : sum;
      rounded = rounded >>> shift_amount;
      if (rounded > 7) begin
        clipped = 1'b1;
        return 7;
      end
      if (rounded < -8) begin
        clipped = 1'b1;
        return -8;
      end
      return rounded;
    endfunction

    static function int unsigned saturating_add(input int unsigned total,
                                                input longint unsigned add,
                                                input int unsigned limit);
      longint unsigned result;
      result = longint'(total) + add;
      return (result > longint'(limit)) ? limit : int'(result);
    endfunction

    // Reset and input stream

    function void reset();
      history.delete();
      events.delete();
      snapshot_defined = 1'b0;
      snapshot_ready = 1'b0;
      snapshot.delete();
      snap_length = 0;
      snap_saturated = 0;
      snap_start = 0;
      snap_generation++;
      parity_invert = 1'b0;
      for (int bank = 0; bank < CODE_BANKS; bank++) begin
        bank_generation[bank]++;
        for (int word = 0; word < CODE_WORDS; word++) code_defined[bank][word] = 1'b0;
      end
      pinned_code.delete();
      code_cache.delete();
      last_cells_key = "";
      restart_power_state();
    endfunction

    function void add_input(logic [3:0] vi, logic [3:0] vq);
      history.push_back({vq, vi});
    endfunction

    function longint unsigned sample_count();
      return longint'(history.size());
    endfunction

    // Raw input sample at a count, for testbench checks
    function void input_sample(longint unsigned count, output logic [3:0] vi,
                               output logic [3:0] vq);
      logic [7:0] sample;
      if (count >= longint'(history.size())) begin
        report_error($sformatf("input sample %0d not yet added", count));
        vi = 'x;
        vq = 'x;
        return;
      end
      sample = history[count];
      vi = sample[3:0];
      vq = sample[7:4];
    endfunction

    // Events on the free-running resampler

    protected function void add_event(longint unsigned position, stream_event_e kind,
                                      int unsigned value);
      stream_event_t item;
      int index;
      item.position = position;
      item.kind = kind;
      item.value = value;
      index = events.size();
      while (index > 0 && events[index-1].position > position) index--;
      events.insert(index, item);
      if (position < power_position || index < power_next_event) restart_power_state();
    endfunction

    protected function void restart_power_state();
      power_position = 0;
      power_next_event = 0;
      power_rate = RATE_RESET;
      power_phase = '0;
      power_sum_i = 0;
      power_sum_q = 0;
      power_log = PWR_LOG_RESET;
      power_accumulator = 0;
      power_outputs = 0;
      power_mean_value = '0;
      power_count_value = '0;
    endfunction

    static function int unsigned effective_pwr_log(input int unsigned value);
      return (value >= PWR_LOG_MIN && value <= PWR_LOG_MAX) ? value : PWR_LOG_MAX;
    endfunction

    // CAP_RATE write, acting from the next input sample
    function void set_rate(logic [31:0] rate);
      add_event(sample_count(), EVENT_RATE, rate);
    endfunction

    // CAP_CTRL[12:8] write, acting from the next input sample
    function void set_pwr_log(int unsigned value);
      add_event(sample_count(), EVENT_PWR_LOG, value);
    endfunction

    function void pwr_restart();
      add_event(sample_count(), EVENT_PWR_RESTART, 0);
    endfunction

    protected function void advance_power();
      logic [32:0] next_phase;
      logic [7:0] sample;
      // Apply the events at a position before its sample, and those at the end at once
      forever begin
        while (power_next_event < events.size() &&
               events[power_next_event].position == power_position) begin
          case (events[power_next_event].kind)
            EVENT_RATE: power_rate = events[power_next_event].value;
            EVENT_RESTART: begin
              power_phase = '0;
              power_sum_i = 0;
              power_sum_q = 0;
            end
            EVENT_PWR_RESTART: begin
              power_accumulator = 0;
              power_outputs = 0;
              power_count_value = '0;
            end
            default: power_log = effective_pwr_log(events[power_next_event].value);
          endcase
          power_next_event++;
        end
        if (power_position >= longint'(history.size())) break;

        sample = history[power_position];
        power_sum_i += level(sample[3:0]);
        power_sum_q += level(sample[7:4]);
        next_phase = {1'b0, power_phase} + {1'b0, power_rate};
        power_phase = next_phase[31:0];
        if (next_phase[32]) begin
          power_accumulator += longint'(power_sum_i * power_sum_i + power_sum_q * power_sum_q);
          power_outputs++;
          power_sum_i = 0;
          power_sum_q = 0;
          if (power_outputs >= (64'd1 << power_log)) begin
            power_mean_value = 32'(power_accumulator >> power_log);
            power_count_value = power_count_value + 1;
            power_accumulator = 0;
            power_outputs = 0;
          end
        end
        power_position++;
      end
    endfunction

    // PWR_MEAN and PWR_COUNT after every sample added so far
    function void power_windows(output logic [31:0] mean, output logic [31:0] count);
      advance_power();
      mean = power_mean_value;
      count = power_count_value;
    endfunction

    function logic [31:0] pwr_mean();
      advance_power();
      return power_mean_value;
    endfunction

    function logic [31:0] pwr_count();
      advance_power();
      return power_count_value;
    endfunction

    // Capture and snapshot

    function void capture(longint unsigned start_count, int unsigned len, int unsigned rate,
                          int unsigned shift);
      if (len < 4 || len > snap_samples || len % 4 != 0)
        report_error($sformatf("capture of %0d outputs is out of range", len));
      if (rate < RATE_MIN) report_error($sformatf("capture rate %h is below the minimum", rate));
      if (shift > 7) report_error($sformatf("capture shift %0d is above 7", shift));
      snapshot_defined = 1'b1;
      snapshot_ready = 1'b0;
      snap_start = start_count;
      snap_length = len;
      snap_rate = rate;
      snap_shift = shift;
      snap_saturated = 0;
      snap_generation++;
      add_event(start_count, EVENT_RATE, rate);
      add_event(start_count, EVENT_RESTART, 0);
    endfunction

    // Build the snapshot once its input samples are all present
    protected function bit build_snapshot();
      logic [32:0] next_phase;
      logic [7:0] sample;
      longint unsigned position;
      int unsigned produced;
      int sum_i;
      int sum_q;
      int value_i;
      int value_q;
      logic [31:0] phase;
      bit clipped;

      if (!snapshot_defined) begin
        report_error("no capture since reset");
        return 1'b0;
      end
      if (snapshot_ready) return 1'b1;

      snapshot = new[snap_length];
      snap_saturated = 0;
      phase = '0;
      sum_i = 0;
      sum_q = 0;
      produced = 0;
      position = snap_start;
      while (produced < snap_length) begin
        if (position >= longint'(history.size())) begin
          report_error($sformatf("capture from %0d needs more than the %0d input samples added",
                                 snap_start, history.size()));
          return 1'b0;
        end
        sample = history[position];
        sum_i += level(sample[3:0]);
        sum_q += level(sample[7:4]);
        next_phase = {1'b0, phase} + {1'b0, snap_rate};
        phase = next_phase[31:0];
        if (next_phase[32]) begin
          clipped = 1'b0;
          value_i = requantize(sum_i, snap_shift, clipped);
          value_q = requantize(sum_q, snap_shift, clipped);
          snapshot[produced] = {4'(value_q), 4'(value_i)};
          if (clipped) snap_saturated = saturating_add(snap_saturated, 1, CAP_SAT_MAX);
          produced++;
          sum_i = 0;
          sum_q = 0;
        end
        position++;
      end
      snapshot_ready = 1'b1;
      return 1'b1;
    endfunction

    function int unsigned snapshot_length();
      return snapshot_defined ? snap_length : 0;
    endfunction

    function longint unsigned capture_start();
      return snap_start;
    endfunction

    // Words past the capture's length read as undefined
    function bit snapshot_word_defined(int unsigned w);
      return snapshot_defined && w < snap_length / SNAP_LANES;
    endfunction

    function logic [31:0] snapshot_word(int unsigned w);
      if (!snapshot_defined || w >= snap_length / SNAP_LANES) return 'x;
      if (!build_snapshot()) return 'x;
      return {snapshot[4*w+3], snapshot[4*w+2], snapshot[4*w+1], snapshot[4*w]};
    endfunction

    function void snapshot_sample(int unsigned s, output int qi, output int qq);
      qi = 0;
      qq = 0;
      if (!build_snapshot()) return;
      if (s >= snap_length) begin
        report_error($sformatf("snapshot sample %0d past the length %0d", s, snap_length));
        return;
      end
      qi = signed4(snapshot[s][3:0]);
      qq = signed4(snapshot[s][7:4]);
    endfunction

    function int unsigned capture_sat();
      if (!build_snapshot()) return 0;
      return snap_saturated;
    endfunction

    // Code banks

    // TEST[0], stored inverted parity for the following writes
    function void set_test_parity(bit invert);
      parity_invert = invert;
    endfunction

    function void write_code(int bank, int word, logic [31:0] data);
      if (bank < 0 || bank >= CODE_BANKS || word < 0 || word >= CODE_WORDS) begin
        report_error($sformatf("code write to bank %0d word %0d is out of range", bank,
                               word));
        return;
      end
      code_data[bank][word] = data;
      code_parity_bit[bank][word] = (^data) ^ parity_invert;
      code_defined[bank][word] = 1'b1;
      bank_generation[bank]++;
    endfunction

    // A window read returns the word, and SLVERR when parity_ok is clear
    function void code_word(int bank, int word, output logic [31:0] data, output bit parity_ok);
      data = 'x;
      parity_ok = 1'b0;
      if (bank < 0 || bank >= CODE_BANKS || word < 0 || word >= CODE_WORDS) return;
      if (!code_defined[bank][word]) return;
      data = code_data[bank][word];
      parity_ok = ((^data) == code_parity_bit[bank][word]);
    endfunction

    // Replica

    // Real parts of the L replica samples
    function void replica(job_t job, ref int values[], output bit parity_error);
      int unsigned period;
      int unsigned chip;
      int unsigned word;
      int sign;
      int bank;
      logic [31:0] fraction;
      logic [32:0] next_fraction;
      longint unsigned subcarrier_phase;

      period = 1 << job.log_n;
      bank = int'(job.bank);
      values = new[job.padded ? 2 * period : period];
      parity_error = 1'b0;
      chip = 0;
      fraction = '0;
      for (int unsigned j = 0; j < period; j++) begin
        word = chip >> 5;
        if (word >= CODE_WORDS || !code_defined[bank][word]) begin
          report_error($sformatf("replica reads code bank %0d word %0d, which was not written",
                                 bank, word));
          sign = 1;
        end else begin
          if ((^code_data[bank][word]) != code_parity_bit[bank][word]) parity_error = 1'b1;
          sign = code_data[bank][word][chip%32] ? -1 : 1;
        end
        if (job.m != 0) begin
          subcarrier_phase = (longint'(fraction) * job.m) >> 32;
          if (subcarrier_phase[0]) sign = -sign;
        end
        values[j] = sign * REPLICA_LEVEL;

        next_fraction = {1'b0, fraction} + {1'b0, job.code_step};
        fraction = next_fraction[31:0];
        if (next_fraction[32]) chip = (chip + 1 == int'(job.code_len)) ? 0 : chip + 1;
      end
    endfunction

    function bit job_parity_error(job_t job);
      int values[];
      bit parity_error;
      replica(job, values, parity_error);
      return parity_error;
    endfunction

    // START's CONFIG check against a snapshot length
    function bit job_config_ok(job_t job, int unsigned snap_len);
      longint unsigned period;
      int unsigned blocks_read;
      if (job.m[0] || int'(job.m) > M_MAX) return 1'b0;
      if (job.code_len == 0 || int'(job.code_len) > MAX_CODE_LEN) return 1'b0;
      if (job.code_step == 0) return 1'b0;
      if (int'(job.log_n) < LOG_N_MIN || (64'd1 << job.log_n) > longint'(n_max)) return 1'b0;
      if (job.blocks == 0 || job.bin_count == 0 || job.excl == 0) return 1'b0;
      period = 64'd1 << job.log_n;
      blocks_read = job.padded ? int'(job.blocks) + 1 : int'(job.blocks);
      return (blocks_read * period <= longint'(snap_len));
    endfunction

    // Code spectrum

    protected function string code_fields(job_t job);
      return $sformatf("b%0d m%0d c%0d s%h n%0d p%0d x%h", job.bank, job.m, job.code_len,
                       job.code_step, job.log_n, job.padded, job.scale_code);
    endfunction

    protected function string current_code_key(job_t job);
      return $sformatf("%s g%0d", code_fields(job), bank_generation[job.bank]);
    endfunction

    protected function spt_acq_code_spectrum make_code_spectrum(job_t job);
      spt_acq_code_spectrum entry;
      int values[];
      int saturations;
      entry = new();
      entry.bank = int'(job.bank);
      replica(job, values, entry.parity_error);
      entry.spectrum = new[values.size()];
      foreach (values[j]) begin
        entry.spectrum[j].re = values[j];
        entry.spectrum[j].im = 0;
      end
      saturations = fft_forward(entry.spectrum, int'(job.log_n) + int'(job.padded), job.scale_code);
      entry.saturations = saturations;
      return entry;
    endfunction

    // Drop spectra of rewritten banks that no job holds
    protected function void prune_code_cache(int bank, string keep);
      string stale[$];
      bit held;
      foreach (code_cache[key]) begin
        if (code_cache[key].bank != bank || key == keep) continue;
        held = 1'b0;
        foreach (pinned_code[fields])
          if (pinned_code[fields] == key) held = 1'b1;
        if (!held) stale.push_back(key);
      end
      foreach (stale[i]) code_cache.delete(stale[i]);
    endfunction

    protected function string code_key(job_t job);
      string fields;
      string key;
      fields = code_fields(job);
      if (pinned_code.exists(fields) && code_cache.exists(pinned_code[fields]))
        return pinned_code[fields];
      key = current_code_key(job);
      if (!code_cache.exists(key)) begin
        code_cache[key] = make_code_spectrum(job);
        prune_code_cache(int'(job.bank), key);
      end
      return key;
    endfunction

    // Optional, at the cycle the job leaves the queue: holds the bank's code as it is now
    function void start_job(job_t job);
      string fields;
      string key;
      fields = code_fields(job);
      key = current_code_key(job);
      if (!code_cache.exists(key)) code_cache[key] = make_code_spectrum(job);
      pinned_code[fields] = key;
      prune_code_cache(int'(job.bank), key);
    endfunction

    function int unsigned code_sat(job_t job);
      string key;
      key = code_key(job);
      return (code_cache[key].saturations > SAT_COUNT_MAX) ? SAT_COUNT_MAX :
          code_cache[key].saturations;
    endfunction

    // Search steps

    function logic [31:0] doppler_word(job_t job, int bin);
      return job.f0 + job.df * 32'(bin);
    endfunction

    function logic [31:0] drift(job_t job, int bin);
      return job.drift0 + job.drift_step * 32'(bin);
    endfunction

    function void wipe_entry(int index, output int cosine, output int sine);
      cosine = wipe_cos[index%WIPE_STEPS];
      sine = wipe_sin[index%WIPE_STEPS];
    endfunction

    // One sample times e^(-j phi)
    function void wipe(int qi, int qq, logic [31:0] phi, output int yi, output int yq);
      int index;
      index = int'(phi[31:26]);
      yi = qi * wipe_cos[index] + qq * wipe_sin[index];
      yq = qq * wipe_cos[index] - qi * wipe_sin[index];
    endfunction

    static function int unsigned cell_offset(int k, logic [31:0] drift_word, int unsigned period);
      longint scaled;
      scaled = (longint'(k) * longint'($signed(drift_word)) + 64'sd32768) >>> 16;
      return int'(scaled & (longint'(period) - 1));
    endfunction

    // Add one block's powers at its offset
    static function void accumulate(ref longint unsigned cells[],
                                    const ref longint unsigned power[],
                                    input int k, input logic [31:0] drift_word,
                                    inout bit cell_saturated);
      int unsigned period;
      int unsigned offset;
      int unsigned target;
      longint unsigned total;
      period = cells.size();
      offset = cell_offset(k, drift_word, period);
      for (int unsigned t = 0; t < period; t++) begin
        target = (t - offset) & (period - 1);
        if (k == 0) begin
          cells[target] = power[t];
        end else begin
          total = cells[target] + power[t];
          if (total > CELL_MAX) begin
            total = CELL_MAX;
            cell_saturated = 1'b1;
          end
          cells[target] = total;
        end
      end
    endfunction

    static function void peak_search(const ref longint unsigned cells[], input int unsigned excl,
                                     input int unsigned thr, output bin_outcome_t outcome);
      int unsigned period;
      int unsigned log_n;
      int unsigned distance;
      bit found;
      period = cells.size();
      log_n = $clog2(period);
      outcome.max_value = cells[0];
      outcome.max_index = 0;
      outcome.sum = 0;
      foreach (cells[c]) begin
        outcome.sum += cells[c];
        if (cells[c] > outcome.max_value) begin
          outcome.max_value = cells[c];
          outcome.max_index = c;
        end
      end
      outcome.left = cells[(outcome.max_index + period - 1) % period];
      outcome.right = cells[(outcome.max_index + 1) % period];

      found = 1'b0;
      outcome.second_value = 0;
      outcome.second_index = 0;
      foreach (cells[c]) begin
        distance = (c > outcome.max_index) ? c - outcome.max_index : outcome.max_index - c;
        if (period - distance < distance) distance = period - distance;
        if (distance < excl) continue;
        if (!found || cells[c] > outcome.second_value) begin
          outcome.second_value = cells[c];
          outcome.second_index = c;
          found = 1'b1;
        end
      end

      outcome.mean = outcome.sum >> log_n;
      outcome.detected = (256 * outcome.max_value >= longint'(thr) * outcome.mean);
    endfunction

    // Bin computation

    protected function string bin_key(job_t job, int bin);
      return $sformatf("%s S%0d n%0d p%0d k%0d f%h d%h r%h t%h x%h y%h u%0d w%0d h%0d e%0d B%0d",
                       code_key(job), snap_generation, job.log_n, job.padded, job.blocks, job.f0,
                       job.df, job.drift0, job.drift_step, job.scale_data, job.scale_inv,
                       job.mul_shift, job.pwr_shift, job.thr, job.excl, bin);
    endfunction

    protected function void compute_bin(job_t job, int bin, string key,
                                        output bin_outcome_t outcome);
      spt_acq_code_spectrum code;
      cplx_t block[];
      longint unsigned power[];
      int unsigned period;
      int unsigned length;
      int unsigned first;
      int log_length;
      logic [31:0] doppler;
      logic [31:0] drift_word;
      logic [31:0] phi;
      logic [7:0] sample;
      int value_i;
      int value_q;
      int index;
      bit cell_saturated;
      int saturations;
      longint unsigned sat_fwd;
      longint unsigned sat_mul;
      longint unsigned sat_inv;

      code = code_cache[code_key(job)];
      period = 1 << job.log_n;
      log_length = int'(job.log_n) + int'(job.padded);
      length = 1 << log_length;
      doppler = doppler_word(job, bin);
      drift_word = drift(job, bin);
      last_cells = new[period];
      power = new[period];
      block = new[length];
      cell_saturated = 1'b0;
      sat_fwd = 0;
      sat_mul = 0;
      sat_inv = 0;

      for (int k = 0; k < job.blocks; k++) begin
        // Wipe the block's samples
        first = k * period;
        phi = doppler * first;
        for (int unsigned j = 0; j < length; j++) begin
          sample = snapshot[first+j];
          value_i = sample[3] ? int'(sample[3:0]) - 16 : int'(sample[3:0]);
          value_q = sample[7] ? int'(sample[7:4]) - 16 : int'(sample[7:4]);
          index = int'(phi[31:26]);
          block[j].re = value_i * wipe_cos[index] + value_q * wipe_sin[index];
          block[j].im = value_q * wipe_cos[index] - value_i * wipe_sin[index];
          phi += doppler;
        end

        // Correlate with the code
        saturations = fft_forward(block, log_length, job.scale_data);
        sat_fwd += longint'(saturations);
        saturations = conj_multiply(block, code.spectrum, int'(job.mul_shift));
        sat_mul += longint'(saturations);
        saturations = fft_inverse(block, log_length, job.scale_inv);
        sat_inv += longint'(saturations);

        // Accumulate the powers of lags 0 to N - 1
        for (int unsigned t = 0; t < period; t++) begin
          power[t] = (longint'(block[t].re) * block[t].re + longint'(block[t].im) * block[t].im) >>
              job.pwr_shift;
        end
        accumulate(last_cells, power, k, drift_word, cell_saturated);
      end

      peak_search(last_cells, int'(job.excl), int'(job.thr), outcome);
      outcome.cell_saturated = cell_saturated;
      outcome.sat_fwd = (sat_fwd > longint'(SAT_COUNT_MAX)) ? SAT_COUNT_MAX : int'(sat_fwd);
      outcome.sat_mul = (sat_mul > longint'(SAT_COUNT_MAX)) ? SAT_COUNT_MAX : int'(sat_mul);
      outcome.sat_inv = (sat_inv > longint'(SAT_COUNT_MAX)) ? SAT_COUNT_MAX : int'(sat_inv);
      last_cells_key = key;
    endfunction

    protected function bit job_ready(job_t job, int bin);
      if (!build_snapshot()) return 1'b0;
      if (!job_config_ok(job, snap_length)) begin
        report_error($sformatf("job does not pass the START checks against a snapshot of %0d",
                               snap_length));
        return 1'b0;
      end
      if (bin < 0 || bin >= job.bin_count) begin
        report_error($sformatf("bin %0d of a job of %0d bins", bin, job.bin_count));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Results of one bin, computed once
    function bit bin_outcome(job_t job, int bin, output bin_outcome_t outcome);
      string key;
      outcome = '{default: 0};
      if (!job_ready(job, bin)) return 1'b0;
      if (code_cache[code_key(job)].parity_error)
        report_error("the job's code has a parity error and gives no bin record");
      key = bin_key(job, bin);
      if (!bin_cache.exists(key)) begin
        compute_bin(job, bin, key, outcome);
        bin_cache[key] = outcome;
      end
      outcome = bin_cache[key];
      return 1'b1;
    endfunction

    function void bin_cells(job_t job, int bin, ref longint unsigned cells[]);
      string key;
      bin_outcome_t outcome;
      cells = new[0];
      if (!job_ready(job, bin)) return;
      key = bin_key(job, bin);
      if (key != last_cells_key) begin
        compute_bin(job, bin, key, outcome);
        bin_cache[key] = outcome;
      end
      cells = last_cells;
    endfunction

    // Records and summaries

    protected function void pack_record(job_t job, int bin, bin_outcome_t outcome,
                                        ref logic [63:0] beats[$]);
      beats.push_back({REC_TYPE_BIN, 6'b0, outcome.cell_saturated, outcome.detected, job.tag,
                       16'(bin), 16'(outcome.max_index)});
      beats.push_back({doppler_word(job, bin), 32'(outcome.max_value)});
      beats.push_back({32'(outcome.left), 32'(outcome.right)});
      beats.push_back({32'(outcome.second_value), 32'(outcome.mean)});
      beats.push_back({16'(outcome.second_index), 16'(outcome.sat_fwd), 16'(outcome.sat_mul),
                       16'(outcome.sat_inv)});
    endfunction

    // The queue is cleared and holds the five beats
    function void bin_record(job_t job, int bin, ref logic [63:0] beats[$]);
      bin_outcome_t outcome;
      beats.delete();
      void'(bin_outcome(job, bin, outcome));
      pack_record(job, bin, outcome, beats);
    endfunction

    // The queue is cleared and holds every record and then the summary
    function void job_beats(job_t job, longint unsigned capture_start, int bins_recorded,
                            end_cause_e cause, ref logic [63:0] beats[$]);
      bin_outcome_t outcome;
      bin_outcome_t best;
      int recorded;
      int best_bin;
      int unsigned code_saturations;
      int unsigned sat_fwd;
      int unsigned sat_mul;
      int unsigned sat_inv;
      bit parity_error;

      beats.delete();
      recorded = (bins_recorded < 0) ? int'(job.bin_count) : bins_recorded;
      if (recorded > int'(job.bin_count)) begin
        report_error($sformatf("%0d bins recorded of a job of %0d bins", recorded,
                               job.bin_count));
        recorded = int'(job.bin_count);
      end
      if (cause == CAUSE_DONE && recorded != int'(job.bin_count))
        report_error($sformatf("cause DONE with %0d of %0d bins", recorded, job.bin_count));
      if (cause == CAUSE_PARITY || cause == CAUSE_CANCELLED) begin
        if (bins_recorded > 0) report_error($sformatf("cause %s with bin records", cause.name()));
        recorded = 0;
      end
      if (cause != CAUSE_CANCELLED) begin
        parity_error = job_parity_error(job);
        if (parity_error != (cause == CAUSE_PARITY))
          report_error($sformatf("cause %s but the parity error of the replica's code is %0d",
                                 cause.name(), parity_error));
      end

      // Records and totals
      best_bin = -1;
      best = '{default: 0};
      sat_fwd = 0;
      sat_mul = 0;
      sat_inv = 0;
      for (int bin = 0; bin < recorded; bin++) begin
        void'(bin_outcome(job, bin, outcome));
        pack_record(job, bin, outcome, beats);
        if (best_bin < 0 || outcome.max_value > best.max_value) begin
          best_bin = bin;
          best = outcome;
        end
        sat_fwd = saturating_add(sat_fwd, longint'(outcome.sat_fwd), SAT_COUNT_MAX);
        sat_mul = saturating_add(sat_mul, longint'(outcome.sat_mul), SAT_COUNT_MAX);
        sat_inv = saturating_add(sat_inv, longint'(outcome.sat_inv), SAT_COUNT_MAX);
      end
      code_saturations = (cause == CAUSE_DONE || cause == CAUSE_ABORTED) ? code_sat(job) : 0;

      // Summary
      beats.push_back({REC_TYPE_SUMMARY, cause, job.tag,
                       (best_bin < 0) ? 16'(NO_BIN) : 16'(best_bin), 16'(recorded)});
      beats.push_back(capture_start);
      beats.push_back({32'h0, 32'(best.max_value)});
      beats.push_back({32'(best.mean), 16'(best.max_index), 7'b0, best.detected, 8'b0});
      beats.push_back({16'(code_saturations), 16'(sat_fwd), 16'(sat_mul), 16'(sat_inv)});
    endfunction

    // Bits of a summary beat that the model decides
    static function logic [63:0] summary_mask(int beat, end_cause_e cause);
      if (beat == 2) return 64'h0000_0000_FFFF_FFFF;
      if (beat == 4 && cause == CAUSE_PARITY) return 64'h0000_FFFF_FFFF_FFFF;
      return '1;
    endfunction

  endclass

endpackage
