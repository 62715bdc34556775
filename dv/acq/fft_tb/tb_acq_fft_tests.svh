// Acquisition FFT tests, included in tb_acq_fft

localparam int SMALL_LOG_MAX = (LOG_L_MAX < 12) ? LOG_L_MAX : 12;
localparam int CLIP_LOG = (LOG_L_MAX < 13) ? LOG_L_MAX : 13;

function automatic int halvings(input int n, input logic [15:0] mask);
  int count;
  count = 0;
  for (int q = 0; q < n; q++) count += int'(mask[q]);
  return count;
endfunction

// Amplitude of random data that keeps the output near peak
function automatic int amplitude_for(input int n, input logic [15:0] mask, input int peak);
  int grow;
  grow = (n - halvings(n, mask) + 1) / 2;
  return (peak >> grow) > 4 ? (peak >> grow) : 4;
endfunction

function automatic logic [15:0] pick_mask(input int choice);
  case (choice % 6)
    0: return 16'h0000;
    1: return 16'hFFFF;
    2: return 16'h5555;
    3: return 16'hAAAA;
    default: return 16'($urandom);
  endcase
endfunction

function automatic int pick_gap(input int n);
  case ($urandom_range(9))
    0, 1, 2: return 0;
    3: return 1;
    4: return $urandom_range(2, 5);
    5, 6: return $urandom_range(6, 64);
    7: return $urandom_range(65, 1 << n);
    8: return $urandom_range(1 << n, 3 << n);
    default: return $urandom_range(20);
  endcase
endfunction

// Random data sized to the mask, now and then overloaded
function automatic fft_frame random_frame(input string label, input int n, input logic [15:0] mask,
                                          input int gap);
  fft_frame frame;
  int amplitude;
  frame = stimulus.make(label, n, mask, gap);
  amplitude = amplitude_for(n, mask, 12000);
  if ($urandom_range(9) == 0) amplitude = 32767;
  else amplitude = amplitude >> $urandom_range(2);
  stimulus.fill_random(frame, amplitude);
  return frame;
endfunction

task automatic test_impulse();
  fft_frame frame;
  int positions[$];
  int length;
  int re;
  int im;
  for (int n = LOG_N_MIN; n <= SMALL_LOG_MAX; n++) begin
    length = 1 << n;
    positions = '{0, 1, 2, 3, length / 4, length / 2 - 1, length / 2, 3 * length / 4, length - 1,
                  $urandom_range(length - 1), $urandom_range(length - 1)};
    foreach (positions[p]) begin
      if (p % 3 == 0) begin
        re = 32767;
        im = -32768;
      end else begin
        re = signed_range(4000);
        im = signed_range(4000);
      end
      frame = stimulus.make($sformatf("impulse at %0d", positions[p]), n, pick_mask(p), $urandom_range(4));
      stimulus.fill_impulse(frame, positions[p], re, im);
      send(frame);
    end
    $display("impulse: n=%0d, %0d frames queued", n, positions.size());
  end
endtask

task automatic test_tone();
  fft_frame frame;
  real tone_bins[$];
  int length;
  logic [15:0] mask;
  real amplitude;
  for (int n = LOG_N_MIN; n <= SMALL_LOG_MAX; n++) begin
    length = 1 << n;
    tone_bins = '{0.0, 1.0, real'(length / 4 + 3), real'(length - 1), real'($urandom_range(length - 1)),
             0.5, 10.25, real'(length / 3) + 0.37, real'($urandom_range(length - 1)) + 0.5};
    foreach (tone_bins[b]) begin
      mask = (b % 2 == 0) ? 16'hFFFF : 16'h5555;
      amplitude = 30000.0 / (2.0 ** (n - halvings(n, mask)));
      frame = stimulus.make($sformatf("tone at bin %.2f", tone_bins[b]), n, mask, $urandom_range(8));
      stimulus.fill_tone(frame, tone_bins[b], amplitude, 0.1 * b);
      send(frame);
    end

    // Overload on purpose
    frame = stimulus.make("overloaded tone", n, 16'h0000, 3);
    stimulus.fill_tone(frame, 5.0, 32000.0, 0.0);
    send(frame);
    $display("tone: n=%0d, %0d frames queued", n, tone_bins.size() + 1);
  end
endtask

task automatic test_random();
  int n;
  int run;
  int sent;
  idle_noise = 1'b1;
  sent = 0;
  while (sent < 40) begin
    n = $urandom_range(LOG_N_MIN, SMALL_LOG_MAX);
    run = $urandom_range(1, 6);
    for (int k = 0; k < run; k++) begin
      send(random_frame("random", n, 16'($urandom), pick_gap(n)));
      sent++;
    end
  end
  $display("random: %0d frames queued", sent);
endtask

task automatic test_lengths();
  for (int n = LOG_N_MIN; n <= LOG_L_MAX; n++) begin
    send(random_frame("length", n, 16'hFFFF, $urandom_range(3)));
    send(random_frame("length", n, 16'hAAAA, 0));
    $display("lengths: n=%0d, 2 frames queued", n);
    drain();
  end
  send(random_frame("length back to the shortest", LOG_N_MIN, 16'($urandom), 0));
endtask

task automatic test_back_to_back();
  idle_noise = 1'b1;
  for (int k = 0; k < 24; k++) begin
    send(random_frame("back to back", LOG_N_MIN, pick_mask(k), 0));
  end
  for (int k = 0; k < 8; k++) begin
    send(random_frame("back to back", LOG_N_MIN + 1, pick_mask(k + 3), 0));
  end
  $display("back_to_back: 32 frames queued");
endtask

task automatic test_gaps();
  int n;
  idle_noise = 1'b1;
  for (int k = 0; k < 30; k++) begin
    n = (k < 20) ? LOG_N_MIN : LOG_N_MIN + 1;
    send(random_frame("gap", n, pick_mask(k), pick_gap(n)));
  end
  $display("gaps: 30 frames queued");
endtask

task automatic test_log_l_change();
  int plan[$];
  int n;
  idle_noise = 1'b1;
  plan = '{10, 12, 10, 11, 11, 13, 10, 12, 11, 10, 12, 12};
  foreach (plan[k]) begin
    n = (plan[k] > LOG_L_MAX) ? LOG_L_MAX : plan[k];
    send(random_frame("log_l change", n, pick_mask(k), $urandom_range(3)));
  end
  $display("log_l_change: %0d frames queued", plan.size());
endtask

task automatic test_meta();
  fft_frame frame;
  logic [$bits(frame_meta_t)-1:0] bits;
  idle_noise = 1'b1;

  // All zero, all one, then a walking one across every meta bit
  for (int k = -2; k < $bits(frame_meta_t); k++) begin
    bits = (k == -1) ? '1 : '0;
    if (k >= 0) bits[k] = 1'b1;
    frame = stimulus.make($sformatf("meta %0d", k), LOG_N_MIN, 16'h0000, (k % 2 == 0) ? 0 : pick_gap(LOG_N_MIN));
    frame.meta = frame_meta_t'(bits);
    stimulus.fill_random(frame, amplitude_for(LOG_N_MIN, frame.meta.scale, 12000));
    send(frame);
  end
  $display("meta: %0d frames queued", $bits(frame_meta_t) + 2);
endtask

task automatic test_masks();
  logic [15:0] masks[$];
  fft_frame frame;
  int n;
  for (n = LOG_N_MIN; n <= SMALL_LOG_MAX; n++) begin
    masks = '{16'h0000, 16'hFFFF, 16'h5555, 16'hAAAA, 16'h00FF, 16'hFF00, 16'($urandom), 16'($urandom)};
    for (int q = 0; q < n; q++) masks.push_back(16'(1) << q);
    masks.push_back(16'h5555 | (16'hFFFF << n));
    masks.push_back(16'($urandom) & ~(16'hFFFF << n));
    foreach (masks[k]) begin
      frame = stimulus.make($sformatf("mask %0d", k), n, masks[k], 0);
      stimulus.fill_random(frame, amplitude_for(n, masks[k], 12000));
      send(frame);
    end
    $display("masks: n=%0d, %0d frames back to back", n, masks.size());
  end
endtask

task automatic test_saturation();
  fft_frame frame;
  logic [15:0] masks[4];
  bit clipped_count_seen;
  masks = '{16'h0000, 16'hFFFF, 16'h5555, 16'($urandom)};
  for (int n = LOG_N_MIN; n <= SMALL_LOG_MAX; n++) begin
    for (int kind = 0; kind < 4; kind++) begin
      foreach (masks[m]) begin
        frame = stimulus.make($sformatf("full scale kind %0d", kind), n, masks[m], $urandom_range(2));
        stimulus.fill_full_scale(frame, kind);
        send(frame);
      end
    end

    // -j and +j rotations of -32768
    frame = stimulus.make("rotation of -32768", n, 16'h0000, 0);
    stimulus.fill_impulse(frame, (1 << n) / 4, -32768, -32768);
    send(frame);
    if (frame.saturations == 0) begin
      sb.error($sformatf("%s does not saturate in the model", frame.describe()));
    end
    $display("saturation: n=%0d, 17 frames queued", n);
  end

  // Raw count above 0xFFFF, clipped at the port
  frame = stimulus.make("count clipped", CLIP_LOG, 16'h0000, 0);
  stimulus.fill_full_scale(frame, 0);
  send(frame);
  clipped_count_seen = frame.saturations > SAT_COUNT_MAX;
  $display("saturation: n=%0d frame counts %0d saturations", CLIP_LOG, frame.saturations);
  if (!clipped_count_seen) sb.error("no frame reaches a count above 0xFFFF");
endtask

task automatic test_reset();
  fft_frame frame;
  int length;

  // Reset in mid input frame
  length = 1 << (LOG_N_MIN + 1);
  send(random_frame("cut by reset", LOG_N_MIN + 1, 16'hFFFF, 0));
  while (beats_sent < longint'(length) / 3) @(posedge clk);
  $display("reset: reset after %0d input values", beats_sent);
  reset_unit(7);
  idle_cycles(3 * length + 100);
  send(random_frame("after reset", LOG_N_MIN + 1, 16'h5555, 2));
  drain();

  // Reset in mid output frame
  length = 1 << LOG_N_MIN;
  send(random_frame("cut by reset", LOG_N_MIN, 16'hFFFF, 0));
  send(random_frame("cut by reset", LOG_N_MIN, 16'h0F0F, 0));
  while (sb.current == null || sb.beat < length / 2) @(posedge clk);
  $display("reset: reset at output value %0d", sb.beat);
  reset_unit(3);
  idle_cycles(3 * length + 100);

  // Reset as the last input value enters
  send(random_frame("cut by reset", LOG_N_MIN, 16'hAAAA, 0));
  while (driving == null || drive_beat < length - 1) @(posedge clk);
  reset_unit(1);
  idle_cycles(3 * length + 100);

  // Frame in the first cycle after reset
  length = 1 << LOG_N_MIN;
  @(negedge clk);
  rst_request = 1'b0;
  idle_cycles(4);
  send(random_frame("first cycle after reset", LOG_N_MIN, 16'hFFFF, 0));
  reset_unit(2);
  drain();

  // Clean frames of another length
  for (int k = 0; k < 3; k++) begin
    send(random_frame("after reset", SMALL_LOG_MAX, pick_mask(k), 0));
  end
  $display("reset: clean frames queued");
endtask

task automatic run_test(input string name);
  case (name)
    "impulse": test_impulse();
    "tone": test_tone();
    "random": test_random();
    "lengths": test_lengths();
    "back_to_back": test_back_to_back();
    "gaps": test_gaps();
    "log_l_change": test_log_l_change();
    "meta": test_meta();
    "masks": test_masks();
    "saturation": test_saturation();
    "reset": test_reset();
    default: begin
      $display("TEST FAILED: unknown test %s", name);
      $finish;
    end
  endcase
endtask
