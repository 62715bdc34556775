// Formal harness of the update mailbox

module spt_sch_mbox_fv
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   upd_valid,
    input logic [            5:0] upd_lanes,
    input logic [BLOCK_TAG_W-1:0] apply_block,
    input logic [BLOCK_TAG_W-1:0] corr_block,
    input logic                   sel_low,
    input logic                   take,
    input logic                   take_upd,
    input logic                   pick
);

  logic                                  start_q = 1'b1;
  nco_upd_t                              upd;
  logic        [             SLOT_W-1:0] sel_slot;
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

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start :
  assume property (@(posedge clk) !start_q || !rst_n);

  // Two slots, and free bits in the session and every rate
  always_comb begin
    upd                 = '0;
    upd.slot[0]         = upd_lanes[0];
    upd.session[1:0]    = upd_lanes[2:1];
    upd.code_rate[0]    = upd_lanes[3];
    upd.carrier_rate[0] = upd_lanes[4];
    upd.code_step[0]    = upd_lanes[5];
    upd.apply_block     = apply_block;
  end

  assign sel_slot = SLOT_W'(sel_low);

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

  // Lemmas that close the induction: the followed slot's mailbox holds the update, and its
  // flags stand against the block of the cycle before
  logic [     SLOT_W-1:0] slot;
  logic [BLOCK_TAG_W-1:0] ahead_before;
  logic                   stored_ok;

  assign slot = u_props.followed_q.slot;
  assign ahead_before = u_props.followed_q.apply_block - u_props.block_q;

  always_comb begin
    stored_ok = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if (slot == SLOT_W'(c)) begin
        stored_ok = u_dut.upd_held[c] && (u_dut.upd_session[c] == u_props.followed_q.session)
                 && (u_dut.upd_apply[c] == u_props.followed_q.apply_block)
                 && (u_dut.upd_code_rate[c] == u_props.followed_q.code_rate)
                 && (u_dut.upd_carrier_rate[c] == u_props.followed_q.carrier_rate)
                 && (u_dut.upd_code_step[c] == u_props.followed_q.code_step);
      end
    end
  end

  l_stored :
  assert property (@(posedge clk) !rst_n || !u_props.follow_q || stored_ok);
  l_flags :
  assert property (@(posedge clk) !rst_n || !u_props.follow_q || !u_props.steady_q
                             || ((u_dut.upd_now_q[slot] == (ahead_before == '0))
                                 && (u_dut.upd_late_q[slot] == ahead_before[BLOCK_TAG_W-1])));
  l_slot :
  assert property (@(posedge clk) !rst_n || !u_props.follow_q || (slot[SLOT_W-1:1] == '0));

endmodule
