// Loop processor against its mutant, with its units as black boxes

module spt_lp_miter
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic      [NUM_ENGINES-1:0] dump_valid,
    input dump_rec_t [NUM_ENGINES-1:0] dump_rec,

    input logic                  cfg_valid,
    input logic [ CHANNEL_W-1:0] cfg_channel,
    input logic                  cfg_bank,
    input logic [CFG_WORD_W-1:0] cfg_word,
    input logic [          31:0] cfg_data,
    input logic                  sess_valid,
    input logic [ CHANNEL_W-1:0] sess_channel,
    input logic [ SESSION_W-1:0] sess_tag,
    input logic                  sess_running,
    input logic [     GEN_W-1:0] sess_gen
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned POST_STAGES = 18 + spt_lp_pkg::FILTER_LATENCY + 1;

  logic started = 1'b0;

  spt_dump_if gold_dump[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_dump_if gate_dump[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if gold_upd[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if gate_upd[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_lpcfg_if gold_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_lpcfg_if gate_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_stat_if gold_stat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_stat_if gate_stat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if gold_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if gate_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Drive both copies alike
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign gold_dump[e].valid = dump_valid[e];
    assign gold_dump[e].rec   = dump_rec[e];
    assign gate_dump[e].valid = dump_valid[e];
    assign gate_dump[e].rec   = dump_rec[e];
  end

  assign gold_cfg.cfg_valid    = cfg_valid;
  assign gold_cfg.cfg_channel  = cfg_channel;
  assign gold_cfg.cfg_bank     = cfg_bank;
  assign gold_cfg.cfg_word     = cfg_word;
  assign gold_cfg.cfg_data     = cfg_data;
  assign gold_cfg.sess_valid   = sess_valid;
  assign gold_cfg.sess_channel = sess_channel;
  assign gold_cfg.sess_tag     = sess_tag;
  assign gold_cfg.sess_running = sess_running;
  assign gold_cfg.sess_gen     = sess_gen;
  assign gate_cfg.cfg_valid    = cfg_valid;
  assign gate_cfg.cfg_channel  = cfg_channel;
  assign gate_cfg.cfg_bank     = cfg_bank;
  assign gate_cfg.cfg_word     = cfg_word;
  assign gate_cfg.cfg_data     = cfg_data;
  assign gate_cfg.sess_valid   = sess_valid;
  assign gate_cfg.sess_channel = sess_channel;
  assign gate_cfg.sess_tag     = sess_tag;
  assign gate_cfg.sess_running = sess_running;
  assign gate_cfg.sess_gen     = sess_gen;

  spt_lp #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_gold (
      .clk  (clk),
      .rst_n(rst_n),
      .dump (gold_dump),
      .upd  (gold_upd),
      .cfg  (gold_cfg),
      .stat (gold_stat),
      .rec  (gold_rec)
  );

  spt_lp_mutant #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_gate (
      .clk  (clk),
      .rst_n(rst_n),
      .dump (gate_dump),
      .upd  (gate_upd),
      .cfg  (gate_cfg),
      .stat (gate_stat),
      .rec  (gate_rec)
  );

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold.entry_gap_q == u_gate.entry_gap_q);
      assume (u_gold.fetch_valid_q == u_gate.fetch_valid_q);
      assume (u_gold.fetch_tag_q == u_gate.fetch_tag_q);
      assume (u_gold.enter_tag_q == u_gate.enter_tag_q);
      assume (u_gold.slot_fetched_q == u_gate.slot_fetched_q);
      assume (u_gold.slot_ready_q == u_gate.slot_ready_q);
      assume (u_gold.slot_floor_ready_q == u_gate.slot_floor_ready_q);
      assume (u_gold.slot_live_q == u_gate.slot_live_q);
      assume (u_gold.slot_killed_q == u_gate.slot_killed_q);
      assume (u_gold.slot_front_boc_q == u_gate.slot_front_boc_q);
      assume (u_gold.slot_hold_q == u_gate.slot_hold_q);
      assume (u_gold.slot_rise_q == u_gate.slot_rise_q);
      assume (u_gold.mon_bus.req_valid == u_gate.mon_bus.req_valid);
      assume (u_gold.mon_bus.req_marker == u_gate.mon_bus.req_marker);
      assume (u_gold.mon_bus.req_tag == u_gate.mon_bus.req_tag);
      assume (u_gold.mon_bus.req_channel == u_gate.mon_bus.req_channel);
      assume (u_gold.mon_bus.req_first == u_gate.mon_bus.req_first);
      assume (u_gold.mon_bus.req_boc == u_gate.mon_bus.req_boc);
      assume (u_gold.mon_bus.req_mag == u_gate.mon_bus.req_mag);
      assume (u_gold.mon_bus.req_energy_early == u_gate.mon_bus.req_energy_early);
      assume (u_gold.mon_bus.req_energy_late == u_gate.mon_bus.req_energy_late);
      assume (u_gold.mon_bus.req_side_early == u_gate.mon_bus.req_side_early);
      assume (u_gold.mon_bus.req_side_late == u_gate.mon_bus.req_side_late);
      assume (u_gold.mon_bus.req_phase_error == u_gate.mon_bus.req_phase_error);
      assume (u_gold.mon_bus.req_nsamp == u_gate.mon_bus.req_nsamp);
      assume (u_gold.mon_bus.req_floor == u_gate.mon_bus.req_floor);
      assume (u_gold.mon_bus.req_cn0_offset == u_gate.mon_bus.req_cn0_offset);
      assume (u_gold.mon_bus.req_sat == u_gate.mon_bus.req_sat);
      assume (u_gold.mon_bus.req_sig_thr == u_gate.mon_bus.req_sig_thr);
      assume (u_gold.mon_bus.req_avg_shift == u_gate.mon_bus.req_avg_shift);
      assume (u_gold.mon_bus.req_slip_shift == u_gate.mon_bus.req_slip_shift);
      assume (u_gold.mon_bus.req_lock_on == u_gate.mon_bus.req_lock_on);
      assume (u_gold.mon_bus.req_lock_off == u_gate.mon_bus.req_lock_off);
      assume (u_gold.mon_bus.req_pli_thr == u_gate.mon_bus.req_pli_thr);
      assume (u_gold.mon_bus.req_slip_thr == u_gate.mon_bus.req_slip_thr);
      assume (u_gold.mon_bus.req_boc_cfg == u_gate.mon_bus.req_boc_cfg);
      for (int t = 0; t < SLOTS; t++) begin
        assume (u_gold.slot_rec_q[t] == u_gate.slot_rec_q[t]);
        assume (u_gold.slot_dump_q[t] == u_gate.slot_dump_q[t]);
        assume (u_gold.slot_first_q[t] == u_gate.slot_first_q[t]);
        assume (u_gold.slot_cfg_q[t] == u_gate.slot_cfg_q[t]);
        assume (u_gold.slot_track_q[t] == u_gate.slot_track_q[t]);
        assume (u_gold.slot_wide_q[t] == u_gate.slot_wide_q[t]);
        assume (u_gold.slot_floor_q[t] == u_gate.slot_floor_q[t]);
        assume (u_gold.slot_front_kappa_q[t] == u_gate.slot_front_kappa_q[t]);
        assume (u_gold.slot_front_q[t] == u_gate.slot_front_q[t]);
        assume (u_gold.slot_error_q[t] == u_gate.slot_error_q[t]);
        assume (u_gold.slot_disc_q[t] == u_gate.slot_disc_q[t]);
        assume (u_gold.slot_answer_q[t] == u_gate.slot_answer_q[t]);
      end
      for (int s = 0; s < POST_STAGES; s++) begin
        assume (u_gold.post_valid_q[s] == u_gate.post_valid_q[s]);
        assume (u_gold.post_tag_q[s] == u_gate.post_tag_q[s]);
        assume (u_gold.post_marker_q[s] == u_gate.post_marker_q[s]);
      end
    end
  end

  // The units answer alike when asked alike, so their outputs are taken as equal in both
  // copies; the lemmas below keep every input of the units equal
  always_comb begin
    assume (u_gold.grant_valid == u_gate.grant_valid);
    assume (u_gold.grant_engine == u_gate.grant_engine);
    assume (u_gold.in_valid == u_gate.in_valid);
    assume (u_gold.in_current == u_gate.in_current);
    assume (u_gold.in_rec == u_gate.in_rec);
    assume (u_gold.in_dump == u_gate.in_dump);
    assume (u_gold.in_acc == u_gate.in_acc);
    assume (u_gold.in_started == u_gate.in_started);
    assume (u_gold.in_issue == u_gate.in_issue);
    assume (u_gold.issue_tag == u_gate.issue_tag);
    assume (u_gold.inflight == u_gate.inflight);
    assume (u_gold.vec_busy == u_gate.vec_busy);
    assume (u_gold.vec_valid == u_gate.vec_valid);
    assume (u_gold.vec_tag == u_gate.vec_tag);
    assume (u_gold.vec_pass == u_gate.vec_pass);
    assume (u_gold.vec_re == u_gate.vec_re);
    assume (u_gold.vec_im == u_gate.vec_im);
    assume (u_gold.fetch_busy == u_gate.fetch_busy);
    assume (u_gold.front_boc == u_gate.front_boc);
    assume (u_gold.front_pull == u_gate.front_pull);
    assume (u_gold.base_valid == u_gate.base_valid);
    assume (u_gold.base_index == u_gate.base_index);
    assume (u_gold.base_data == u_gate.base_data);
    assume (u_gold.track_valid == u_gate.track_valid);
    assume (u_gold.track_index == u_gate.track_index);
    assume (u_gold.track_data == u_gate.track_data);
    assume (u_gold.wide_valid == u_gate.wide_valid);
    assume (u_gold.wide_index == u_gate.wide_index);
    assume (u_gold.wide_data == u_gate.wide_data);
    assume (u_gold.ext_valid == u_gate.ext_valid);
    assume (u_gold.ext_index == u_gate.ext_index);
    assume (u_gold.ext_data == u_gate.ext_data);
    assume (u_gold.floor_valid == u_gate.floor_valid);
    assume (u_gold.floor_tag == u_gate.floor_tag);
    assume (u_gold.floor_out == u_gate.floor_out);
    assume (u_gold.cordic_out_valid == u_gate.cordic_out_valid);
    assume (u_gold.cordic_out_id == u_gate.cordic_out_id);
    assume (u_gold.cordic_out_mag == u_gate.cordic_out_mag);
    assume (u_gold.cordic_out_angle == u_gate.cordic_out_angle);
    assume (u_gold.pcf_valid == u_gate.pcf_valid);
    assume (u_gold.pcf_tag == u_gate.pcf_tag);
    assume (u_gold.pcf_front == u_gate.pcf_front);
    assume (u_gold.pcf_early == u_gate.pcf_early);
    assume (u_gold.pcf_late == u_gate.pcf_late);
    assume (u_gold.div_out_valid == u_gate.div_out_valid);
    assume (u_gold.div_out_tag == u_gate.div_out_tag);
    assume (u_gold.div_out_disc == u_gate.div_out_disc);
    assume (u_gold.mon_bus.rsp_valid == u_gate.mon_bus.rsp_valid);
    assume (u_gold.mon_bus.rsp_tag == u_gate.mon_bus.rsp_tag);
    assume (u_gold.mon_bus.rsp_code_lock == u_gate.mon_bus.rsp_code_lock);
    assume (u_gold.mon_bus.rsp_lock_rise == u_gate.mon_bus.rsp_lock_rise);
    assume (u_gold.mon_bus.rsp_carrier_lock == u_gate.mon_bus.rsp_carrier_lock);
    assume (u_gold.mon_bus.rsp_cn0 == u_gate.mon_bus.rsp_cn0);
    assume (u_gold.mon_bus.rsp_sat == u_gate.mon_bus.rsp_sat);
    assume (u_gold.mon_bus.rsp_side_peak == u_gate.mon_bus.rsp_side_peak);
    assume (u_gold.mon_bus.rsp_slip == u_gate.mon_bus.rsp_slip);
    assume (u_gold.mon_bus.rsp_recovery == u_gate.mon_bus.rsp_recovery);
    assume (u_gold.mon_bus.rsp_hold == u_gate.mon_bus.rsp_hold);
    assume (u_gold.mon_bus.rsp_step == u_gate.mon_bus.rsp_step);
    assume (u_gold.mon_bus.rsp_failed == u_gate.mon_bus.rsp_failed);
    assume (u_gold.mon_bus.rsp_kappa == u_gate.mon_bus.rsp_kappa);
    assume (u_gold.mon_bus.front_kappa == u_gate.mon_bus.front_kappa);
    assume (u_gold.filter_out_valid == u_gate.filter_out_valid);
    assume (u_gold.filter_carrier_rate == u_gate.filter_carrier_rate);
    assume (u_gold.filter_code_rate == u_gate.filter_code_rate);
    assume (u_gold.lock_time == u_gate.lock_time);
    assume (u_gold.upd_out == u_gate.upd_out);
    assume (u_gold.stat_valid == u_gate.stat_valid);
    assume (u_gold.stat_out == u_gate.stat_out);
    assume (gold_rec.valid == gate_rec.valid);
    assume (gold_rec.rec == gate_rec.rec);
    for (int e = 0; e < NUM_ENGINES; e++) assume (u_gold.upd_valid[e] == u_gate.upd_valid[e]);
  end

  // Lemmas: every register but slot_ready_q agrees, and a slot's ready bits differ only while
  // nothing has issued into the slot since reset
  always_comb begin
    if (started) begin
      assert (u_gold.entry_gap_q == u_gate.entry_gap_q);
      assert (u_gold.fetch_valid_q == u_gate.fetch_valid_q);
      assert (u_gold.fetch_tag_q == u_gate.fetch_tag_q);
      assert (u_gold.enter_tag_q == u_gate.enter_tag_q);
      assert (u_gold.slot_fetched_q == u_gate.slot_fetched_q);
      assert (u_gold.slot_floor_ready_q == u_gate.slot_floor_ready_q);
      assert (u_gold.slot_live_q == u_gate.slot_live_q);
      assert (u_gold.slot_killed_q == u_gate.slot_killed_q);
      assert (u_gold.slot_front_boc_q == u_gate.slot_front_boc_q);
      assert (u_gold.slot_hold_q == u_gate.slot_hold_q);
      assert (u_gold.slot_rise_q == u_gate.slot_rise_q);
      assert (u_gold.mon_bus.req_valid == u_gate.mon_bus.req_valid);
      assert (u_gold.mon_bus.req_marker == u_gate.mon_bus.req_marker);
      assert (u_gold.mon_bus.req_tag == u_gate.mon_bus.req_tag);
      assert (u_gold.mon_bus.req_channel == u_gate.mon_bus.req_channel);
      assert (u_gold.mon_bus.req_first == u_gate.mon_bus.req_first);
      assert (u_gold.mon_bus.req_boc == u_gate.mon_bus.req_boc);
      assert (u_gold.mon_bus.req_mag == u_gate.mon_bus.req_mag);
      assert (u_gold.mon_bus.req_energy_early == u_gate.mon_bus.req_energy_early);
      assert (u_gold.mon_bus.req_energy_late == u_gate.mon_bus.req_energy_late);
      assert (u_gold.mon_bus.req_side_early == u_gate.mon_bus.req_side_early);
      assert (u_gold.mon_bus.req_side_late == u_gate.mon_bus.req_side_late);
      assert (u_gold.mon_bus.req_phase_error == u_gate.mon_bus.req_phase_error);
      assert (u_gold.mon_bus.req_nsamp == u_gate.mon_bus.req_nsamp);
      assert (u_gold.mon_bus.req_floor == u_gate.mon_bus.req_floor);
      assert (u_gold.mon_bus.req_cn0_offset == u_gate.mon_bus.req_cn0_offset);
      assert (u_gold.mon_bus.req_sat == u_gate.mon_bus.req_sat);
      assert (u_gold.mon_bus.req_sig_thr == u_gate.mon_bus.req_sig_thr);
      assert (u_gold.mon_bus.req_avg_shift == u_gate.mon_bus.req_avg_shift);
      assert (u_gold.mon_bus.req_slip_shift == u_gate.mon_bus.req_slip_shift);
      assert (u_gold.mon_bus.req_lock_on == u_gate.mon_bus.req_lock_on);
      assert (u_gold.mon_bus.req_lock_off == u_gate.mon_bus.req_lock_off);
      assert (u_gold.mon_bus.req_pli_thr == u_gate.mon_bus.req_pli_thr);
      assert (u_gold.mon_bus.req_slip_thr == u_gate.mon_bus.req_slip_thr);
      assert (u_gold.mon_bus.req_boc_cfg == u_gate.mon_bus.req_boc_cfg);
      for (int t = 0; t < SLOTS; t++) begin
        assert (u_gold.slot_rec_q[t] == u_gate.slot_rec_q[t]);
        assert (u_gold.slot_dump_q[t] == u_gate.slot_dump_q[t]);
        assert (u_gold.slot_first_q[t] == u_gate.slot_first_q[t]);
        assert (u_gold.slot_cfg_q[t] == u_gate.slot_cfg_q[t]);
        assert (u_gold.slot_track_q[t] == u_gate.slot_track_q[t]);
        assert (u_gold.slot_wide_q[t] == u_gate.slot_wide_q[t]);
        assert (u_gold.slot_floor_q[t] == u_gate.slot_floor_q[t]);
        assert (u_gold.slot_front_kappa_q[t] == u_gate.slot_front_kappa_q[t]);
        assert (u_gold.slot_front_q[t] == u_gate.slot_front_q[t]);
        assert (u_gold.slot_error_q[t] == u_gate.slot_error_q[t]);
        assert (u_gold.slot_disc_q[t] == u_gate.slot_disc_q[t]);
        assert (u_gold.slot_answer_q[t] == u_gate.slot_answer_q[t]);
        assert ((u_gold.slot_ready_q[t] == u_gate.slot_ready_q[t])
                || (!u_gold.slot_fetched_q[t]
                    && !(u_gold.fetch_valid_q && (u_gold.fetch_tag_q == 3'(t)))));
      end
      for (int s = 0; s < POST_STAGES; s++) begin
        assert (u_gold.post_valid_q[s] == u_gate.post_valid_q[s]);
        assert (u_gold.post_tag_q[s] == u_gate.post_tag_q[s]);
        assert (u_gold.post_marker_q[s] == u_gate.post_marker_q[s]);
      end
    end
  end

  // Compare the entry into the fixed pipeline, the one place that reads slot_ready_q. Every
  // output of the loop processor comes straight from a unit, or from the grant for the ready
  // signals, so the outputs agree once the units' inputs do.
  always_comb begin
    if (started) assert (u_gold.entry == u_gate.entry);
  end

endmodule
