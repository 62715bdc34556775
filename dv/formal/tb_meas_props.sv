// Record FIFO property test

module tb_meas_props;
  import spt_pkg::*;

  parameter int unsigned FIFO_DEPTH = 16;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned MIN_CHECKS = 1000;
  localparam int unsigned MIN_DROPS = 100;
  localparam int unsigned MIN_LOSS_FLAGS = 50;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             rec_valid;
  meas_rec_t        rec;
  logic             m_axis_tvalid;
  logic             m_axis_tready;
  logic      [63:0] m_axis_tdata;
  logic             m_axis_tlast;
  logic             pick;
  int               gap;
  int               ready_pct;

  always #1 clk = ~clk;

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if meas_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if rec_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_ctl_if ctl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rec_bus.valid = rec_valid;
  assign rec_bus.rec   = rec;

  spt_meas #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .block        (block_bus),
      .meas         (meas_bus),
      .rec          (rec_bus),
      .ctl          (ctl_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  spt_meas_props #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .record_drops (ctl_bus.record_drops),
      .record_loss  (ctl_bus.record_loss),
      .pick         (pick)
  );

  function automatic meas_rec_t random_rec();
    meas_rec_t r;
    for (int i = 0; i < $bits(meas_rec_t); i++) begin
      r[i] = 1'($urandom_range(0, 1));
    end
    r.flags[FLAG_RECORD_LOSS] = $urandom_range(0, 9) == 0;
    return r;
  endfunction

  // Hold the measurement sequence still
  initial begin
    block_bus.block_ready = 1'b0;
    block_bus.block_tag   = '0;
    block_bus.power_avg   = '0;
    ctl_bus.sample_count  = '0;
    ctl_bus.meas_enable   = 1'b0;
    ctl_bus.meas_restart  = 1'b0;
    ctl_bus.meas_period   = 32'd512;
    ctl_bus.meas_first    = '0;
  end

  // Offer records at most once per record length, with random backpressure and resets
  initial begin
    rst_n         = 1'b0;
    rec_valid     = 1'b0;
    rec           = '0;
    m_axis_tready = 1'b0;
    pick          = 1'b0;
    gap           = 0;
    ready_pct     = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 15000 == 14999) begin
        $display("cycle %0d: reset, %0d records checked, %0d drops", cycle, u_props.checks,
                 u_props.drops_seen);
        rst_n = 1'b0;
        gap   = 0;
      end else begin
        rst_n = 1'b1;
      end
      if (cycle % 2000 == 0) ready_pct = $urandom_range(20, 100);
      gap       = gap + 1;
      rec_valid = (gap > int'(REC_BEATS - 1)) && ($urandom_range(0, 99) < 40);
      if (rec_valid) gap = 0;
      rec           = random_rec();
      m_axis_tready = $urandom_range(0, 99) < ready_pct;
      pick          = $urandom_range(0, 3) != 0;
    end

    $display("%0d records checked, %0d beats, %0d drops, %0d records with the loss flag",
             u_props.checks, u_props.beats_checked, u_props.drops_seen, u_props.loss_flags);
    if (u_props.checks < MIN_CHECKS) begin
      $display("TEST FAILED: fewer than %0d records checked", MIN_CHECKS);
    end else if (u_props.drops_seen < MIN_DROPS) begin
      $display("TEST FAILED: fewer than %0d drops", MIN_DROPS);
    end else if (u_props.loss_flags < MIN_LOSS_FLAGS) begin
      $display("TEST FAILED: fewer than %0d loss flags checked", MIN_LOSS_FLAGS);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

// Check the unit's own bound checker at this depth too
bind spt_meas spt_meas_chk #(
    .FIFO_DEPTH (FIFO_DEPTH),
    .OUTQ_DEPTH (OUTQ_DEPTH),
    .REC_BEATS  (spt_pkg::REC_BEATS),
    .MIN_RECORDS(1)
) u_meas_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rec_valid      (rec.valid),
    .rec_loss_flag  (rec.rec.flags[spt_pkg::FLAG_RECORD_LOSS]),
    .take           (take),
    .drop           (drop),
    .publish        (publish),
    .stage_valid_q  (stage_valid_q),
    .stage_free     (stage_free),
    .stage_beat_q   (stage_beat_q),
    .stage_loss_flag(stage_rec_q.flags[spt_pkg::FLAG_RECORD_LOSS]),
    .loss_pending_q (loss_pending_q),
    .wr_ptr_q       (wr_ptr_q),
    .rd_ptr_q       (rd_ptr_q),
    .reserved_q     (reserved_q),
    .filled_q       (filled_q),
    .rd_go          (rd_go),
    .rd_inflight_q  (rd_inflight_q),
    .outq_level_q   (outq_level_q),
    .ram_we         (ram_we)
);
