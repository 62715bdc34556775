// Scheduler update application property test

module tb_sch_upd_props;
  import spt_pkg::*;

  localparam int unsigned CYCLES = 1000000;
  localparam int unsigned MIN_LOADS = 5000;
  localparam int unsigned MIN_APPLIED = 1000;
  localparam int unsigned MIN_DROPPED = 200;
  localparam int unsigned MIN_KEPT = 200;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic        [BLOCK_TAG_W-1:0] next_tag;
  logic        [  SESSION_W-1:0] host_session[CHANNELS_PER_ENGINE];
  logic                          busy_q;
  int unsigned                   busy_left;
  chan_ctx_t                     busy_ctx;
  int unsigned                   starts = 0;
  logic                          reply_valid [CHANNELS_PER_ENGINE];
  int unsigned                   reply_wait  [CHANNELS_PER_ENGINE];
  nco_upd_t                      reply_upd   [CHANNELS_PER_ENGINE];
  int unsigned                   stops = 0;

  always #1 clk = ~clk;

  spt_block_if u_block (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if u_meas (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_host_if u_host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if u_upd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_slot_if u_slot (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_sch u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (u_block),
      .meas        (u_meas),
      .host        (u_host),
      .upd         (u_upd),
      .slot        (u_slot),
      .power_ref   (),
      .buf_rd_req  (),
      .buf_rd_addr (),
      .buf_rd_grant(1'b0),
      .buf_rd_valid(1'b0),
      .buf_rd_data ('0)
  );

  spt_sch_upd_props u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .upd_valid        (u_upd.valid),
      .upd              (u_upd.upd),
      .take             (u_dut.take),
      .take_slot        (u_dut.sel),
      .load             (u_slot.load),
      .load_slot        (u_slot.channel[SLOT_W-1:0]),
      .load_block       (u_slot.block_tag),
      .load_session     (u_slot.ctx.session),
      .load_upd_valid   (u_slot.upd_valid),
      .load_code_rate   (u_slot.upd_code_rate),
      .load_carrier_rate(u_slot.upd_carrier_rate),
      .load_code_step   (u_slot.upd_code_step)
  );

  // Quiet inputs
  assign u_block.wr_en       = 1'b0;
  assign u_block.wr_addr     = '0;
  assign u_block.wr_data     = '0;
  assign u_block.power_avg   = '0;
  assign u_meas.meas_valid   = 1'b0;
  assign u_meas.meas_sample  = '0;
  assign u_host.code_req     = 1'b0;
  assign u_host.code_write   = 1'b0;
  assign u_host.code_addr    = '0;
  assign u_host.code_wdata   = '0;
  assign u_host.code_inject  = 1'b0;
  assign u_slot.primed       = 1'b1;
  assign u_slot.smp_ready    = 1'b1;
  assign u_slot.code_rd      = 1'b0;
  assign u_slot.code_rd_addr = '0;

  // Run each loaded slot for a few cycles and hand its context back unchanged
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      busy_left <= 0;
    end else if (u_slot.load) begin
      busy_q    <= 1'b1;
      busy_left <= $urandom_range(2, 30);
      busy_ctx  <= u_slot.ctx;
    end else if (u_slot.kill) begin
      busy_q <= 1'b0;
    end else if (busy_q && (busy_left != 0)) begin
      busy_left <= busy_left - 1;
    end else begin
      busy_q <= 1'b0;
    end
  end

  assign u_slot.done    = busy_q && (busy_left == 0) && !u_slot.load;
  assign u_slot.ctx_out = busy_ctx;

  // Answer most loads with an update for one to three blocks on, after a delay that can meet the
  // slot's next take, as the loop processor does, with a stale or a random session now and then
  task automatic answer_load();
    logic [SLOT_W-1:0] slot_index;
    slot_index = u_slot.channel[SLOT_W-1:0];
    if ($urandom_range(0, 99) < 70) begin
      reply_valid[slot_index]            = 1'b1;
      reply_wait[slot_index]             = $urandom_range(0, 99) < 50 ? 0 : $urandom_range(1, 500);
      reply_upd[slot_index]              = '0;
      reply_upd[slot_index].slot         = slot_index;
      reply_upd[slot_index].session      = u_slot.ctx.session;
      reply_upd[slot_index].apply_block  = u_slot.block_tag + BLOCK_TAG_W'($urandom_range(1, 3));
      reply_upd[slot_index].code_rate    = $urandom;
      reply_upd[slot_index].carrier_rate = $urandom;
      reply_upd[slot_index].code_step    = {2'($urandom), 32'($urandom)};
      if ($urandom_range(0, 99) < 10) begin
        reply_upd[slot_index].session = reply_upd[slot_index].session - 1'b1;
      end
      if ($urandom_range(0, 99) < 5) reply_upd[slot_index].session = SESSION_W'($urandom);
    end
  endtask

  // Send the first reply that is due, one a cycle
  task automatic send_reply();
    logic sent;
    sent        = 1'b0;
    u_upd.valid = 1'b0;
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
      if (reply_valid[s] && (reply_wait[s] == 0) && !sent) begin
        u_upd.valid    = 1'b1;
        u_upd.upd      = reply_upd[s];
        reply_valid[s] = 1'b0;
        sent           = 1'b1;
      end else if (reply_valid[s] && (reply_wait[s] != 0)) begin
        reply_wait[s]--;
      end
    end
  endtask

  // Issue START and STOP as the register block does, a new session for each
  task automatic host_command();
    logic [SLOT_W-1:0] slot_index;
    slot_index       = SLOT_W'($urandom);
    u_host.cmd_valid = 1'b0;
    u_host.cmd       = '0;
    if ($urandom_range(0, 9999) < 8) begin
      host_session[slot_index] = host_session[slot_index] + 1'b1;
      u_host.cmd_valid         = 1'b1;
      u_host.cmd.slot          = slot_index;
      u_host.cmd.session       = host_session[slot_index];
      if ($urandom_range(0, 99) < 80) begin
        u_host.cmd.kind        = CMD_START;
        u_host.cmd.start_block = next_tag + BLOCK_TAG_W'($urandom_range(1, 2));
        starts++;
      end else begin
        u_host.cmd.kind = CMD_STOP;
        stops++;
      end
    end
  endtask

  initial begin
    int unsigned gap;
    rst_n               = 1'b0;
    next_tag            = BLOCK_TAG_W'($urandom);
    u_block.block_ready = 1'b0;
    u_block.block_tag   = '0;
    u_upd.valid         = 1'b0;
    u_upd.upd           = '0;
    u_host.cmd_valid    = 1'b0;
    u_host.cmd          = '0;
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
      host_session[s] = '0;
      reply_valid[s]  = 1'b0;
    end
    gap = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Commit a configuration to every slot first, as the host must before a START
    for (int s = 0; s < CHANNELS_PER_ENGINE; s++) begin
      u_host.cmd_valid = 1'b1;
      u_host.cmd       = '0;
      u_host.cmd.kind  = CMD_CONFIG;
      u_host.cmd.slot  = SLOT_W'(s);
      @(negedge clk);
    end
    u_host.cmd_valid = 1'b0;

    // Hand over blocks every 250 to 450 cycles, which a full engine sometimes overruns
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 250000 == 249999) begin
        $display("cycle %0d: reset, %0d loads checked", cycle, u_props.loads);
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      u_block.block_ready = 1'b0;
      if (gap == 0) begin
        u_block.block_ready = 1'b1;
        u_block.block_tag   = next_tag;
        next_tag            = next_tag + 1'b1;
        gap                 = $urandom_range(250, 450);
      end else begin
        gap--;
      end
      if (u_slot.load) answer_load();
      send_reply();
      if (!u_upd.valid && ($urandom_range(0, 999) < 2)) begin
        u_upd.valid           = 1'b1;
        u_upd.upd.slot        = SLOT_W'($urandom);
        u_upd.upd.session     = SESSION_W'($urandom);
        u_upd.upd.apply_block = next_tag + BLOCK_TAG_W'($urandom_range(0, 3));
      end
      host_command();
    end

    $display("%0d loads checked: %0d applied, %0d dropped, %0d kept; %0d STARTs, %0d STOPs",
             u_props.loads, u_props.applied, u_props.dropped, u_props.kept, starts, stops);
    if (u_props.loads < MIN_LOADS) begin
      $display("TEST FAILED: fewer than %0d loads checked", MIN_LOADS);
    end else if (u_props.applied < MIN_APPLIED) begin
      $display("TEST FAILED: fewer than %0d updates applied", MIN_APPLIED);
    end else if (u_props.dropped < MIN_DROPPED) begin
      $display("TEST FAILED: fewer than %0d updates dropped for their session", MIN_DROPPED);
    end else if (u_props.kept < MIN_KEPT) begin
      $display("TEST FAILED: fewer than %0d updates kept for a later block", MIN_KEPT);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
