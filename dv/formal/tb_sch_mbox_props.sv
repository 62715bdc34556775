// Update mailbox property test

module tb_sch_mbox_props;
  import spt_pkg::*;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned MIN_CHECKS = 2000;
  localparam int unsigned MIN_TAKEN = 1000;
  localparam int unsigned MIN_NOW = 300;

  logic                                  clk = 1'b0;
  logic                                  rst_n;
  logic                                  upd_valid;
  nco_upd_t                              upd;
  logic        [        BLOCK_TAG_W-1:0] corr_block;
  logic        [             SLOT_W-1:0] sel_slot;
  logic                                  take;
  logic                                  take_upd;
  logic                                  pick;
  logic                                  sel_start_due;
  nco_state_t                            sel_start_init;
  logic        [          SESSION_W-1:0] sel_start_session;
  logic                                  sel_stop;
  eng_cfg_t                              sel_cfg;
  logic        [              GEN_W-1:0] sel_gen;
  logic                                  sel_upd_valid;
  logic        [          SESSION_W-1:0] sel_upd_session;
  logic        [                   31:0] sel_upd_code_rate;
  logic signed [                   31:0] sel_upd_carrier_rate;
  logic signed [                   33:0] sel_upd_code_step;
  logic                                  sel_upd_now;
  logic                                  sel_upd_late;
  logic        [CHANNELS_PER_ENGINE-1:0] start_due;
  logic        [CHANNELS_PER_ENGINE-1:0] stop_pend;
  logic        [          SESSION_W-1:0] start_session        [CHANNELS_PER_ENGINE];
  logic                                  block_moved;

  always #1 clk = ~clk;

  spt_sch_mbox u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_valid           (1'b0),
      .cmd                 ('0),
      .upd_valid           (upd_valid),
      .upd                 (upd),
      .corr_block          (corr_block),
      .sel_slot            (sel_slot),
      .sel_start_due       (sel_start_due),
      .sel_start_init      (sel_start_init),
      .sel_start_session   (sel_start_session),
      .sel_stop            (sel_stop),
      .sel_cfg             (sel_cfg),
      .sel_gen             (sel_gen),
      .sel_upd_valid       (sel_upd_valid),
      .sel_upd_session     (sel_upd_session),
      .sel_upd_code_rate   (sel_upd_code_rate),
      .sel_upd_carrier_rate(sel_upd_carrier_rate),
      .sel_upd_code_step   (sel_upd_code_step),
      .sel_upd_now         (sel_upd_now),
      .sel_upd_late        (sel_upd_late),
      .take                (take),
      .take_start          (1'b0),
      .take_stop           (1'b1),
      .take_upd            (take_upd),
      .disarm              ('0),
      .unstop              ('0),
      .start_due           (start_due),
      .stop_pend           (stop_pend),
      .start_session       (start_session)
  );

  spt_sch_mbox_props u_props (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upd_valid           (upd_valid),
      .upd                 (upd),
      .corr_block          (corr_block),
      .sel_slot            (sel_slot),
      .sel_upd_valid       (sel_upd_valid),
      .sel_upd_session     (sel_upd_session),
      .sel_upd_code_rate   (sel_upd_code_rate),
      .sel_upd_carrier_rate(sel_upd_carrier_rate),
      .sel_upd_code_step   (sel_upd_code_step),
      .sel_upd_now         (sel_upd_now),
      .sel_upd_late        (sel_upd_late),
      .take                (take),
      .take_upd            (take_upd),
      .pick                (pick)
  );

  // Write updates naming nearby blocks, step the block, take slots with the block steady
  initial begin
    rst_n       = 1'b0;
    upd_valid   = 1'b0;
    upd         = '0;
    corr_block  = BLOCK_TAG_W'($urandom);
    sel_slot    = '0;
    take        = 1'b0;
    take_upd    = 1'b0;
    pick        = 1'b0;
    block_moved = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 25000 == 24999) begin
        $display("cycle %0d: reset, %0d takes checked", cycle, u_props.checks);
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      block_moved = $urandom_range(0, 99) < 5;
      if (block_moved) corr_block = corr_block + 1'b1;
      upd_valid        = $urandom_range(0, 99) < 20;
      upd.slot         = SLOT_W'($urandom);
      upd.session      = SESSION_W'($urandom);
      upd.apply_block  = corr_block + BLOCK_TAG_W'($urandom_range(0, 4)) - BLOCK_TAG_W'(2);
      upd.code_rate    = $urandom;
      upd.carrier_rate = $urandom;
      upd.code_step    = {2'($urandom), 32'($urandom)};
      sel_slot         = SLOT_W'($urandom);
      take             = !block_moved && u_props.steady_q && ($urandom_range(0, 99) < 30);
      take_upd         = $urandom_range(0, 1) == 0;
      pick             = $urandom_range(0, 1) == 0;
    end

    $display("%0d takes checked, %0d took the update, %0d at its block", u_props.checks,
             u_props.taken_count, u_props.now_count);
    if (u_props.checks < MIN_CHECKS) begin
      $display("TEST FAILED: fewer than %0d takes checked", MIN_CHECKS);
    end else if (u_props.taken_count < MIN_TAKEN) begin
      $display("TEST FAILED: fewer than %0d updates taken", MIN_TAKEN);
    end else if (u_props.now_count < MIN_NOW) begin
      $display("TEST FAILED: fewer than %0d takes at the update's block", MIN_NOW);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
