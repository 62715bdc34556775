// Acquisition FFT testbench

module tb_acq_fft #(
  parameter bit INVERSE = 1'b0,
  parameter int unsigned LOG_L_MAX = 16
);
  import spt_acq_pkg::*;
  import spt_acq_fft_model_pkg::*;
  import tb_acq_fft_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int STALL_BASE = 20000;
  localparam int STALL_PER_POINT = 8;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   rst_n_seen = 1'b1;
  logic   rst_request = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Request changes between edges, so the driver knows the reset of the coming cycle
  always @(posedge clk) rst_n <= rst_request;

  // Unit under test
  logic [LOG_N_W-1:0] log_l = LOG_N_W'(LOG_N_MIN);

  spt_acq_stream_if in_bus (
    .clk(clk),
    .rst_n(rst_n)
  );

  spt_acq_stream_if out_bus (
    .clk(clk),
    .rst_n(rst_n)
  );

  spt_acq_fft #(
    .INVERSE(INVERSE),
    .LOG_L_MAX(LOG_L_MAX)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .log_l(log_l),
    .in(in_bus),
    .out(out_bus)
  );

  // Testbench state
  fft_stimulus    stimulus;
  fft_scoreboard  sb;
  mailbox #(fft_frame) drive_box;
  fft_frame       driving;
  int             drive_beat;
  int             gap_left;
  bit             idle_noise;
  bit             drive_busy;
  longint         beats_sent;
  longint         last_progress;
  longint         watchdog_limit;
  longint         stall_limit;
  string          test_name;

  initial begin
    stimulus = new(INVERSE);
    sb = new();
    drive_box = new();
    driving = null;
    gap_left = 0;
    idle_noise = 1'b0;
    drive_busy = 1'b0;
    beats_sent = 0;
    last_progress = 0;
    watchdog_limit = 50_000_000;
    stall_limit = longint'(STALL_BASE) + longint'(STALL_PER_POINT) * (longint'(1) << LOG_L_MAX);
  end

  // Quiet input cycle, with random values on the data and meta when asked
  task automatic drive_idle();
    in_bus.valid <= 1'b0;
    in_bus.first <= 1'b0;
    in_bus.last <= 1'b0;
    in_bus.sat_count <= '0;
    if (idle_noise) begin
      in_bus.re <= FFT_W'($urandom);
      in_bus.im <= FFT_W'($urandom);
      in_bus.meta <= stimulus.random_meta(16'($urandom));
    end else begin
      in_bus.re <= '0;
      in_bus.im <= '0;
      in_bus.meta <= '0;
    end
  endtask

  task automatic drive_beat_now();
    in_bus.valid <= 1'b1;
    in_bus.first <= (drive_beat == 0);
    in_bus.last <= (drive_beat == driving.length() - 1);
    in_bus.re <= FFT_W'(driving.data[drive_beat].re);
    in_bus.im <= FFT_W'(driving.data[drive_beat].im);
    in_bus.meta <= driving.meta;
    in_bus.sat_count <= '0;
    if (drive_beat == 0) begin
      driving.first_cycle = cycle + 1;
      sb.expect_frame(driving);
    end
    drive_beat++;
    beats_sent++;
    last_progress = cycle;
    if (drive_beat == driving.length()) driving = null;
  endtask

  // Driver: one decision a cycle, log_l changes only with the unit drained
  initial begin
    drive_idle();
    forever begin
      @(posedge clk);
      drive_busy = (driving != null) || (drive_box.num() > 0);
      if (!rst_request) begin
        if (driving != null) begin
          $display("driver: reset abandons %s after %0d values", driving.describe(), drive_beat);
        end
        driving = null;
        gap_left = 0;
        drive_idle();
        continue;
      end
      if (driving == null && drive_box.try_peek(driving) != 0) begin
        if (driving.log_l != int'(log_l)) begin
          if (sb.outstanding() == 0) begin
            $display("driver: log_l %0d -> %0d with the unit drained", log_l, driving.log_l);
            log_l <= LOG_N_W'(driving.log_l);
          end
          driving = null;
          drive_idle();
          continue;
        end
        void'(drive_box.try_get(driving));
        drive_beat = 0;
        gap_left = driving.gap;
      end
      if (driving == null || gap_left > 0) begin
        if (gap_left > 0) gap_left--;
        drive_idle();
      end else begin
        drive_beat_now();
      end
    end
  end

  // Monitor: output stream against the model, and quiet outputs in reset
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    if (!rst_n) begin
      sb.flush(cycle);
      if (!rst_n_seen && out_bus.valid !== 1'b0) begin
        sb.error($sformatf("cycle %0d: out.valid is %b in reset", cycle, out_bus.valid));
      end
    end else if (!rst_n_seen) begin
      if (out_bus.valid !== 1'b0) begin
        sb.error($sformatf("cycle %0d: out.valid is %b in the first cycle after reset", cycle,
                           out_bus.valid));
      end
    end else begin
      if (out_bus.valid === 1'b1) last_progress = cycle;
      sb.observe(out_bus.valid, out_bus.first, out_bus.last, out_bus.re, out_bus.im,
                 out_bus.meta, out_bus.sat_count, cycle);
    end
  end

  // Cycle watchdog, overall and while frames wait
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
    if ((sb.outstanding() > 0 || drive_busy) && cycle - last_progress > longint'(stall_limit)) begin
      $display("TEST FAILED: no progress for %0d cycles with %0d frames inside", stall_limit,
               sb.outstanding());
      $finish;
    end
  end

  // Test steps
  task automatic reset_unit(input int cycles);
    @(negedge clk);
    rst_request = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_request = 1'b1;
    last_progress = cycle;
  endtask

  task automatic send(input fft_frame frame);
    frame.predict(INVERSE);
    drive_box.put(frame);
  endtask

  // Wait until every frame sent has come out
  task automatic drain();
    do @(posedge clk); while (drive_box.num() > 0 || driving != null || sb.outstanding() > 0);
    last_progress = cycle;
  endtask

  task automatic idle_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  `include "tb_acq_fft_tests.svh"

  // Main
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) begin
      $display("tb_acq_fft: watchdog at %0d cycles", watchdog_limit);
    end
    $display("tb_acq_fft: test %s, INVERSE=%0d, LOG_L_MAX=%0d", test_name, INVERSE, LOG_L_MAX);
    reset_unit(RESET_CYCLES);
    run_test(test_name);
    drain();
    idle_cycles(16);
    $display("tb_acq_fft: %0d frames sent, %0d frames and %0d values checked, %0d errors",
             stimulus.next_id, sb.frames_checked, sb.beats_checked, sb.errors);
    foreach (sb.latency[n]) $display("tb_acq_fft: latency n=%0d: %0d cycles", n, sb.latency[n]);
    if (sb.errors == 0 && sb.frames_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
