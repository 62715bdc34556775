// Acquisition FFT testbench classes

package tb_acq_fft_pkg;
  import spt_acq_pkg::*;
  import spt_acq_fft_model_pkg::*;

  localparam int SAT_COUNT_MAX = (1 << SAT_COUNT_W) - 1;
  localparam int ERROR_PRINT_LIMIT = 40;
  localparam int MISMATCH_PRINT_LIMIT = 5;

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int signed_range(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // One frame, its stimulus and the model's answer
  class fft_frame;
    int          id;
    string       label;
    int          log_l;
    int          gap;
    cplx_t       data[];
    frame_meta_t meta;
    cplx_t       expected[];
    int          saturations;
    longint      first_cycle;

    function new(int id, string label, int log_l, logic [15:0] mask, int gap);
      this.id = id;
      this.label = label;
      this.log_l = log_l;
      this.gap = gap;
      this.data = new[1 << log_l];
      foreach (this.data[i]) this.data[i] = '{0, 0};
      this.meta = '0;
      this.meta.scale = mask;
      this.first_cycle = -1;
    endfunction

    function int length();
      return 1 << log_l;
    endfunction

    function void predict(bit inverse);
      expected = data;
      if (inverse) saturations = fft_inverse(expected, log_l, meta.scale);
      else saturations = fft_forward(expected, log_l, meta.scale);
    endfunction

    function string describe();
      return $sformatf("frame %0d (%s, n=%0d, mask %04h)", id, label, log_l, meta.scale);
    endfunction
  endclass

  // Frames of known shapes, in the order the unit takes them
  class fft_stimulus;
    bit inverse;
    int next_id;

    function new(bit inverse);
      this.inverse = inverse;
      this.next_id = 0;
    endfunction

    function frame_meta_t random_meta(logic [15:0] mask);
      logic [$bits(frame_meta_t)-1:0] bits;
      frame_meta_t meta;
      bits = $bits(frame_meta_t)'({$urandom, $urandom, $urandom});
      meta = frame_meta_t'(bits);
      meta.scale = mask;
      return meta;
    endfunction

    function fft_frame make(string label, int log_l, logic [15:0] mask, int gap);
      fft_frame frame;
      frame = new(next_id, label, log_l, mask, gap);
      frame.meta = random_meta(mask);
      next_id++;
      return frame;
    endfunction

    // Natural order for the forward form, bit-reversed for the inverse
    function void place(fft_frame frame, const ref cplx_t natural[]);
      for (int i = 0; i < frame.length(); i++) begin
        frame.data[i] = inverse ? natural[bitrev(i, frame.log_l)] : natural[i];
      end
    endfunction

    function void fill_random(fft_frame frame, int amplitude);
      foreach (frame.data[i]) begin
        frame.data[i].re = signed_range(amplitude);
        frame.data[i].im = signed_range(amplitude);
      end
    endfunction

    function void fill_impulse(fft_frame frame, int position, int re, int im);
      cplx_t natural[];
      natural = new[frame.length()];
      foreach (natural[i]) natural[i] = '{0, 0};
      natural[position] = '{re, im};
      place(frame, natural);
    endfunction

    // Complex tone at a bin that may be fractional
    function void fill_tone(fft_frame frame, real bin, real amplitude, real phase);
      cplx_t natural[];
      real angle;
      natural = new[frame.length()];
      foreach (natural[i]) begin
        angle = TWO_PI * bin * i / frame.length() + phase;
        natural[i].re = round_away(amplitude * $cos(angle));
        natural[i].im = round_away(amplitude * $sin(angle));
      end
      place(frame, natural);
    endfunction

    // Values at or near the ends of the 16-bit range
    function void fill_full_scale(fft_frame frame, int kind);
      int choices[4];
      choices = '{32767, -32768, 32766, -32767};
      foreach (frame.data[i]) begin
        case (kind)
          0: frame.data[i] = '{choices[$urandom_range(3)], choices[$urandom_range(3)]};
          1: frame.data[i] = '{signed_range(32767) - int'($urandom_range(1)), signed_range(32767)};
          2: frame.data[i] = '{32767, 32767};
          default: frame.data[i] = '{-32768, -32768};
        endcase
      end
    endfunction
  endclass

  // Expected frames in order, checked beat by beat
  class fft_scoreboard;
    fft_frame    pending[$];
    fft_frame    current;
    int          beat;
    int          mismatches;
    int          errors;
    int          frames_checked;
    longint      beats_checked;
    int          latency[int];
    bit          verbose;

    function new();
      current = null;
      errors = 0;
      frames_checked = 0;
      beats_checked = 0;
      verbose = 1'b1;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= ERROR_PRINT_LIMIT) $display("ERROR: %s", message);
      else if (errors == ERROR_PRINT_LIMIT + 1) $display("ERROR: further errors are counted only");
    endfunction

    function void expect_frame(fft_frame frame);
      pending.push_back(frame);
    endfunction

    function int outstanding();
      return pending.size() + ((current != null) ? 1 : 0);
    endfunction

    // Reset drops every frame that has entered the unit by this edge
    function void flush(longint cycle);
      fft_frame kept[$];
      int dropped;
      dropped = (current != null) ? 1 : 0;
      foreach (pending[i]) begin
        if (pending[i].first_cycle > cycle) kept.push_back(pending[i]);
        else dropped++;
      end
      if (dropped > 0) $display("scoreboard: reset drops %0d frames", dropped);
      pending = kept;
      current = null;
    endfunction

    function void start_frame(longint cycle);
      current = pending.pop_front();
      beat = 0;
      mismatches = 0;
      if (current.first_cycle < 0) begin
        error($sformatf("%s leaves the unit before it was sent", current.describe()));
        return;
      end
      if (latency.exists(current.log_l)) begin
        if (cycle - current.first_cycle != longint'(latency[current.log_l])) begin
          error($sformatf("%s: latency %0d cycles, earlier frames of n=%0d took %0d",
                          current.describe(), cycle - current.first_cycle, current.log_l,
                          latency[current.log_l]));
        end
      end else begin
        latency[current.log_l] = int'(cycle - current.first_cycle);
        $display("scoreboard: latency for n=%0d is %0d cycles", current.log_l,
                 latency[current.log_l]);
      end
    endfunction

    function void finish_frame(logic [SAT_COUNT_W-1:0] sat_count);
      int want;
      want = min_int(current.saturations, SAT_COUNT_MAX);
      if (sat_count !== SAT_COUNT_W'(want)) begin
        error($sformatf("%s: sat_count %0d, model %0d (raw %0d)", current.describe(), sat_count,
                        want, current.saturations));
      end
      if (mismatches > 0) begin
        error($sformatf("%s: %0d of %0d values differ", current.describe(), mismatches,
                        current.length()));
      end
      frames_checked++;
      if (verbose || mismatches > 0) begin
        $display("scoreboard: %s checked, %0d mismatches, %0d saturations", current.describe(),
                 mismatches, current.saturations);
      end
      current = null;
    endfunction

    // One cycle of the output stream
    function void observe(logic valid, logic first, logic last, logic signed [FFT_W-1:0] re,
                          logic signed [FFT_W-1:0] im, frame_meta_t meta,
                          logic [SAT_COUNT_W-1:0] sat_count, longint cycle);
      if ($isunknown(valid)) begin
        error($sformatf("cycle %0d: out.valid is unknown", cycle));
        return;
      end
      if (!valid) begin
        if (current != null) begin
          error($sformatf("cycle %0d: %s stops after %0d of %0d values", cycle,
                          current.describe(), beat, current.length()));
          current = null;
        end
        return;
      end

      if (current == null) begin
        if (pending.size() == 0) begin
          error($sformatf("cycle %0d: output with no frame inside (first %b)", cycle, first));
          return;
        end
        if (first !== 1'b1) error($sformatf("cycle %0d: output frame starts without first", cycle));
        start_frame(cycle);
        if (current == null) return;
      end else if (first !== 1'b0) begin
        error($sformatf("cycle %0d: first inside %s at value %0d", cycle, current.describe(), beat));
      end

      // Compare one value and the frame's side information
      beats_checked++;
      if (re !== FFT_W'(current.expected[beat].re) || im !== FFT_W'(current.expected[beat].im)) begin
        mismatches++;
        if (mismatches <= MISMATCH_PRINT_LIMIT) begin
          $display("MISMATCH %s index %0d: seen (%0d, %0d), model (%0d, %0d)", current.describe(),
                   beat, re, im, current.expected[beat].re, current.expected[beat].im);
        end
      end
      if (meta !== current.meta) begin
        mismatches++;
        if (mismatches <= MISMATCH_PRINT_LIMIT) begin
          $display("MISMATCH %s index %0d: meta %h, sent %h", current.describe(), beat, meta,
                   current.meta);
        end
      end

      if (last !== (beat == current.length() - 1)) begin
        error($sformatf("cycle %0d: last is %b at value %0d of %s", cycle, last, beat,
                        current.describe()));
      end
      beat++;
      if (last === 1'b1 || beat == current.length()) finish_frame(sat_count);
    endfunction
  endclass

endpackage
