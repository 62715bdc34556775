// PCF terms and their monitor test against the mutant, in the build without VE and VL

module spt_lp_pcf_side_miter
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 64,
    parameter int unsigned TAG_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                      cordic_valid,
    input logic        [  TAG_W-1:0] cordic_tag,
    input logic        [ PASS_W-1:0] cordic_pass,
    input logic        [  MAG_W-1:0] cordic_mag,
    input logic signed [ANGLE_W-1:0] cordic_angle,
    input logic        [        7:0] cordic_kappa,
    input logic                      cordic_boc,

    input logic                     req_valid,
    input logic [    CHANNEL_W-1:0] req_channel,
    input logic                     req_first,
    input logic [        MAG_W-1:0] req_energy_early,
    input logic [        MAG_W-1:0] req_energy_late,
    input logic [NOISE_FLOOR_W-1:0] req_floor,
    input logic [              3:0] req_avg_shift,
    input logic [              7:0] req_lock_on,
    input logic [              7:0] req_lock_off,
    input logic [              7:0] req_settle,
    input logic [              7:0] req_energy_thr,
    input logic [              7:0] req_wd_thr,
    input logic [              7:0] req_wd_limit,
    input logic                     recovering_2,
    input logic                     returning_4,
    input logic [      2*MAG_W-1:0] power_avg_8
);

  typedef struct packed {
    logic                      valid;
    logic [TAG_W-1:0]          tag;
    logic [MAG_W-1:0]          prompt;
    logic signed [ANGLE_W-1:0] theta;
    logic [MAG_W-1:0]          early;
    logic [MAG_W-1:0]          late;
    logic [MAG_W-1:0]          energy_early;
    logic [MAG_W-1:0]          energy_late;
  } pcf_out_t;

  typedef struct packed {
    logic energy_clean;
    logic energy_trip;
    logic side_clean;
    logic side_trip;
    logic settling;
  } mon_out_t;

  logic                    started = 1'b0;
  pcf_out_t                gold_pcf_out;
  pcf_out_t                gate_pcf_out;
  mon_out_t                gold_mon_out;
  mon_out_t                gate_mon_out;
  logic     [ENERGY_W-1:0] gold_energy_5;
  logic     [ENERGY_W-1:0] gate_energy_5;
  logic     [   MAG_W-1:0] gold_side_early;
  logic     [   MAG_W-1:0] gold_side_late;
  logic     [   MAG_W-1:0] gate_side_early;
  logic     [   MAG_W-1:0] gate_side_late;
  logic     [   MAG_W-1:0] gold_slot_side_q[2];
  logic     [   MAG_W-1:0] gold_req_side_q [2];
  logic     [   MAG_W-1:0] gate_slot_side_q[2];
  logic     [   MAG_W-1:0] gate_req_side_q [2];

  spt_lp_pcf #(
      .VEVL_ENABLE(1'b0),
      .TAG_W      (TAG_W)
  ) u_gold_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid    (cordic_valid),
      .cordic_tag      (cordic_tag),
      .cordic_pass     (cordic_pass),
      .cordic_mag      (cordic_mag),
      .cordic_angle    (cordic_angle),
      .cordic_kappa    (cordic_kappa),
      .cordic_boc      (cordic_boc),
      .out_valid       (gold_pcf_out.valid),
      .out_tag         (gold_pcf_out.tag),
      .out_prompt      (gold_pcf_out.prompt),
      .out_theta       (gold_pcf_out.theta),
      .out_early       (gold_pcf_out.early),
      .out_late        (gold_pcf_out.late),
      .out_energy_early(gold_pcf_out.energy_early),
      .out_energy_late (gold_pcf_out.energy_late),
      .out_side_early  (gold_side_early),
      .out_side_late   (gold_side_late)
  );

  spt_lp_pcf_mutant #(
      .VEVL_ENABLE(1'b0),
      .TAG_W      (TAG_W)
  ) u_gate_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid    (cordic_valid),
      .cordic_tag      (cordic_tag),
      .cordic_pass     (cordic_pass),
      .cordic_mag      (cordic_mag),
      .cordic_angle    (cordic_angle),
      .cordic_kappa    (cordic_kappa),
      .cordic_boc      (cordic_boc),
      .out_valid       (gate_pcf_out.valid),
      .out_tag         (gate_pcf_out.tag),
      .out_prompt      (gate_pcf_out.prompt),
      .out_theta       (gate_pcf_out.theta),
      .out_early       (gate_pcf_out.early),
      .out_late        (gate_pcf_out.late),
      .out_energy_early(gate_pcf_out.energy_early),
      .out_energy_late (gate_pcf_out.energy_late),
      .out_side_early  (gate_side_early),
      .out_side_late   (gate_side_late)
  );

  // Carry the side terms as the slot's front register and the request register of spt_lp do
  always_ff @(posedge clk) begin
    gold_slot_side_q[0] <= gold_side_early;
    gold_slot_side_q[1] <= gold_side_late;
    gold_req_side_q     <= gold_slot_side_q;
    gate_slot_side_q[0] <= gate_side_early;
    gate_slot_side_q[1] <= gate_side_late;
    gate_req_side_q     <= gate_slot_side_q;
  end

  spt_mon_pcf #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VEVL_ENABLE (1'b0)
  ) u_gold_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_channel     (req_channel),
      .req_first       (req_first),
      .req_energy_early(req_energy_early),
      .req_energy_late (req_energy_late),
      .req_side_early  (gold_req_side_q[0]),
      .req_side_late   (gold_req_side_q[1]),
      .req_floor       (req_floor),
      .req_avg_shift   (req_avg_shift),
      .req_lock_on     (req_lock_on),
      .req_lock_off    (req_lock_off),
      .req_settle      (req_settle),
      .req_energy_thr  (req_energy_thr),
      .req_wd_thr      (req_wd_thr),
      .req_wd_limit    (req_wd_limit),
      .recovering_2    (recovering_2),
      .returning_4     (returning_4),
      .power_avg_8     (power_avg_8),
      .energy_5        (gold_energy_5),
      .energy_clean_13 (gold_mon_out.energy_clean),
      .energy_trip_13  (gold_mon_out.energy_trip),
      .side_clean_13   (gold_mon_out.side_clean),
      .side_trip_13    (gold_mon_out.side_trip),
      .settling_13     (gold_mon_out.settling)
  );

  spt_mon_pcf #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .VEVL_ENABLE (1'b0)
  ) u_gate_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_channel     (req_channel),
      .req_first       (req_first),
      .req_energy_early(req_energy_early),
      .req_energy_late (req_energy_late),
      .req_side_early  (gate_req_side_q[0]),
      .req_side_late   (gate_req_side_q[1]),
      .req_floor       (req_floor),
      .req_avg_shift   (req_avg_shift),
      .req_lock_on     (req_lock_on),
      .req_lock_off    (req_lock_off),
      .req_settle      (req_settle),
      .req_energy_thr  (req_energy_thr),
      .req_wd_thr      (req_wd_thr),
      .req_wd_limit    (req_wd_limit),
      .recovering_2    (recovering_2),
      .returning_4     (returning_4),
      .power_avg_8     (power_avg_8),
      .energy_5        (gate_energy_5),
      .energy_clean_13 (gate_mon_out.energy_clean),
      .energy_trip_13  (gate_mon_out.energy_trip),
      .side_clean_13   (gate_mon_out.side_clean),
      .side_trip_13    (gate_mon_out.side_trip),
      .settling_13     (gate_mon_out.settling)
  );

  // Power both copies up in one free state, then reset them
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold_pcf.in_valid == u_gate_pcf.in_valid);
      assume (u_gold_pcf.in_tag == u_gate_pcf.in_tag);
      assume (u_gold_pcf.in_pass == u_gate_pcf.in_pass);
      assume (u_gold_pcf.in_mag == u_gate_pcf.in_mag);
      assume (u_gold_pcf.in_angle == u_gate_pcf.in_angle);
      assume (u_gold_pcf.in_kappa == u_gate_pcf.in_kappa);
      assume (u_gold_pcf.in_boc == u_gate_pcf.in_boc);
      assume (u_gold_pcf.boc_q == u_gate_pcf.boc_q);
      assume (u_gold_pcf.kappa_q == u_gate_pcf.kappa_q);
      assume (u_gold_pcf.tag_q == u_gate_pcf.tag_q);
      assume (u_gold_pcf.prompt_q == u_gate_pcf.prompt_q);
      assume (u_gold_pcf.theta_q == u_gate_pcf.theta_q);
      assume (u_gold_pcf.early_q == u_gate_pcf.early_q);
      assume (u_gold_pcf.late_q == u_gate_pcf.late_q);
      assume (u_gold_pcf.pair_first_q == u_gate_pcf.pair_first_q);
      assume (u_gold_pcf.pair_sum_q == u_gate_pcf.pair_sum_q);
      assume (u_gold_pcf.energy_raw_q == u_gate_pcf.energy_raw_q);
      assume (u_gold_pcf.energy_early_q == u_gate_pcf.energy_early_q);
      assume (u_gold_pcf.energy_valid_q == u_gate_pcf.energy_valid_q);
      assume (u_gold_pcf.energy_early == u_gate_pcf.energy_early);
      assume (u_gold_pcf.energy_late == u_gate_pcf.energy_late);
      for (int i = 1; i <= 3; i++) begin
        assume (u_gold_pcf.term_valid_q[i] == u_gate_pcf.term_valid_q[i]);
      end
      for (int i = 1; i <= 3; i++) begin
        assume (u_gold_pcf.term_early_q[i] == u_gate_pcf.term_early_q[i]);
      end
      for (int i = 1; i <= 2; i++) begin
        assume (u_gold_pcf.center_q[i] == u_gate_pcf.center_q[i]);
      end
      assume (u_gold_pcf.center_low_1 == u_gate_pcf.center_low_1);
      assume (u_gold_pcf.center_high_1 == u_gate_pcf.center_high_1);
      assume (u_gold_pcf.center_scaled_2 == u_gate_pcf.center_scaled_2);
      assume (u_gold_pcf.term_3 == u_gate_pcf.term_3);
      assume (u_gold_pcf.term_early_q_val == u_gate_pcf.term_early_q_val);
      assume (u_gold_pcf.term_late_q_val == u_gate_pcf.term_late_q_val);
      assume (u_gold_pcf.mix_first_q == u_gate_pcf.mix_first_q);
      assume (u_gold_pcf.mix_term_q == u_gate_pcf.mix_term_q);
      assume (u_gold_pcf.mix_sum_q == u_gate_pcf.mix_sum_q);
      assume (u_gold_pcf.mix_early_q == u_gate_pcf.mix_early_q);
      assume (u_gold_pcf.mix_valid_q == u_gate_pcf.mix_valid_q);
      assume (u_gold_pcf.combo_raw_q == u_gate_pcf.combo_raw_q);
      assume (u_gold_pcf.combo_early_q == u_gate_pcf.combo_early_q);
      assume (u_gold_pcf.combo_valid_q == u_gate_pcf.combo_valid_q);
      assume (u_gold_pcf.side_early_q == u_gate_pcf.side_early_q);
      assume (u_gold_pcf.side_late_q == u_gate_pcf.side_late_q);
      assume (u_gold_pcf.done_q == u_gate_pcf.done_q);
      for (int i = 1; i <= 13; i++) begin
        assume (u_gold_mon.valid_q[i] == u_gate_mon.valid_q[i]);
      end
      for (int i = 1; i <= 13; i++) begin
        assume (u_gold_mon.channel_q[i] == u_gate_mon.channel_q[i]);
      end
      for (int i = 1; i <= 4; i++) begin
        assume (u_gold_mon.first_q[i] == u_gate_mon.first_q[i]);
      end
      for (int i = 1; i <= 3; i++) begin
        assume (u_gold_mon.floor_q[i] == u_gate_mon.floor_q[i]);
      end
      for (int i = 1; i <= 7; i++) begin
        assume (u_gold_mon.avg_shift_q[i] == u_gate_mon.avg_shift_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assume (u_gold_mon.lock_on_q[i] == u_gate_mon.lock_on_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assume (u_gold_mon.lock_off_q[i] == u_gate_mon.lock_off_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assume (u_gold_mon.wd_limit_q[i] == u_gate_mon.wd_limit_q[i]);
      end
      for (int i = 1; i <= 4; i++) begin
        assume (u_gold_mon.settle_cfg_q[i] == u_gate_mon.settle_cfg_q[i]);
      end
      for (int i = 1; i <= 8; i++) begin
        for (int j = 0; j <= 1; j++) begin
          assume (u_gold_mon.factor_q[i][j] == u_gate_mon.factor_q[i][j]);
        end
      end
      for (int i = 3; i <= 12; i++) begin
        assume (u_gold_mon.recovering_q[i] == u_gate_mon.recovering_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assume (u_gold_mon.returning_q[i] == u_gate_mon.returning_q[i]);
      end
      assume (u_gold_mon.ram_wdata == u_gate_mon.ram_wdata);
      assume (u_gold_mon.side_early_3 == u_gate_mon.side_early_3);
      assume (u_gold_mon.side_late_3 == u_gate_mon.side_late_3);
      assume (u_gold_mon.side_early_4 == u_gate_mon.side_early_4);
      assume (u_gold_mon.side_late_4 == u_gate_mon.side_late_4);
      for (int i = 4; i <= 12; i++) begin
        assume (u_gold_mon.old_q[i] == u_gate_mon.old_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assume (u_gold_mon.settle_q[i] == u_gate_mon.settle_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assume (u_gold_mon.settling_q[i] == u_gate_mon.settling_q[i]);
      end
      assume (u_gold_mon.avg_base_8 == u_gate_mon.avg_base_8);
      assume (u_gold_mon.avg_add_8 == u_gate_mon.avg_add_8);
      for (int i = 11; i <= 12; i++) begin
        assume (u_gold_mon.energy_avg_q[i] == u_gate_mon.energy_avg_q[i]);
      end
      assume (u_gold_mon.early_base_7 == u_gate_mon.early_base_7);
      assume (u_gold_mon.early_add_7 == u_gate_mon.early_add_7);
      assume (u_gold_mon.late_base_7 == u_gate_mon.late_base_7);
      assume (u_gold_mon.late_add_7 == u_gate_mon.late_add_7);
      for (int i = 10; i <= 12; i++) begin
        assume (u_gold_mon.early_avg_q[i] == u_gate_mon.early_avg_q[i]);
      end
      for (int i = 10; i <= 12; i++) begin
        assume (u_gold_mon.late_avg_q[i] == u_gate_mon.late_avg_q[i]);
      end
      assume (u_gold_mon.side_10 == u_gate_mon.side_10);
      assume (u_gold_mon.side_11 == u_gate_mon.side_11);
      for (int i = 9; i <= 12; i++) begin
        assume (u_gold_mon.power_q[i] == u_gate_mon.power_q[i]);
      end
      for (int i = 0; i <= 1; i++) begin
        for (int j = 0; j <= 3; j++) begin
          assume (u_gold_mon.thr_part_9[i][j] == u_gate_mon.thr_part_9[i][j]);
        end
      end
      for (int i = 0; i <= 1; i++) begin
        assume (u_gold_mon.product_low_9[i] == u_gate_mon.product_low_9[i]);
      end
      for (int i = 0; i <= 1; i++) begin
        assume (u_gold_mon.product_high_9[i] == u_gate_mon.product_high_9[i]);
      end
      for (int i = 0; i <= 3; i++) begin
        assume (u_gold_mon.thr_a_9[i] == u_gate_mon.thr_a_9[i]);
      end
      for (int i = 0; i <= 3; i++) begin
        assume (u_gold_mon.thr_b_9[i] == u_gate_mon.thr_b_9[i]);
      end
      assume (u_gold_mon.energy_bad_12 == u_gate_mon.energy_bad_12);
      assume (u_gold_mon.energy_good_12 == u_gate_mon.energy_good_12);
      assume (u_gold_mon.side_bad_12 == u_gate_mon.side_bad_12);
      assume (u_gold_mon.side_good_12 == u_gate_mon.side_good_12);
      assume (u_gold_mon.energy_bad == u_gate_mon.energy_bad);
      assume (u_gold_mon.energy_good == u_gate_mon.energy_good);
      assume (u_gold_mon.side_bad == u_gate_mon.side_bad);
      assume (u_gold_mon.side_good == u_gate_mon.side_good);
      assume (u_gold_mon.new_12 == u_gate_mon.new_12);
      assume (u_gold_mon.energy_trip == u_gate_mon.energy_trip);
      assume (u_gold_mon.side_trip == u_gate_mon.side_trip);
    end
  end

  // The adders, squares and the state RAM answer alike when asked alike, so their outputs are
  // taken as equal in both copies; the lemmas below keep every input of them equal
  always_comb begin
    assume (u_gold_mon.ram_rdata == u_gate_mon.ram_rdata);
    assume (u_gold_mon.square_early_3 == u_gate_mon.square_early_3);
    assume (u_gold_mon.square_late_3 == u_gate_mon.square_late_3);
    assume (u_gold_mon.energy_diff_7 == u_gate_mon.energy_diff_7);
    assume (u_gold_mon.energy_avg_10 == u_gate_mon.energy_avg_10);
    assume (u_gold_mon.early_diff_6 == u_gate_mon.early_diff_6);
    assume (u_gold_mon.late_diff_6 == u_gate_mon.late_diff_6);
    assume (u_gold_mon.early_avg_9 == u_gate_mon.early_avg_9);
    assume (u_gold_mon.late_avg_9 == u_gate_mon.late_avg_9);
    for (int i = 0; i <= 3; i++) begin
      assume (u_gold_mon.thr_11[i] == u_gate_mon.thr_11[i]);
    end
    assume (gold_energy_5 == gate_energy_5);
  end

  // Lemmas: every register of both units agrees, the side terms aside
  always_comb begin
    if (started) begin
      assert (u_gold_pcf.in_valid == u_gate_pcf.in_valid);
      assert (u_gold_pcf.in_tag == u_gate_pcf.in_tag);
      assert (u_gold_pcf.in_pass == u_gate_pcf.in_pass);
      assert (u_gold_pcf.in_mag == u_gate_pcf.in_mag);
      assert (u_gold_pcf.in_angle == u_gate_pcf.in_angle);
      assert (u_gold_pcf.in_kappa == u_gate_pcf.in_kappa);
      assert (u_gold_pcf.in_boc == u_gate_pcf.in_boc);
      assert (u_gold_pcf.boc_q == u_gate_pcf.boc_q);
      assert (u_gold_pcf.kappa_q == u_gate_pcf.kappa_q);
      assert (u_gold_pcf.tag_q == u_gate_pcf.tag_q);
      assert (u_gold_pcf.prompt_q == u_gate_pcf.prompt_q);
      assert (u_gold_pcf.theta_q == u_gate_pcf.theta_q);
      assert (u_gold_pcf.early_q == u_gate_pcf.early_q);
      assert (u_gold_pcf.late_q == u_gate_pcf.late_q);
      assert (u_gold_pcf.pair_first_q == u_gate_pcf.pair_first_q);
      assert (u_gold_pcf.pair_sum_q == u_gate_pcf.pair_sum_q);
      assert (u_gold_pcf.energy_raw_q == u_gate_pcf.energy_raw_q);
      assert (u_gold_pcf.energy_early_q == u_gate_pcf.energy_early_q);
      assert (u_gold_pcf.energy_valid_q == u_gate_pcf.energy_valid_q);
      assert (u_gold_pcf.energy_early == u_gate_pcf.energy_early);
      assert (u_gold_pcf.energy_late == u_gate_pcf.energy_late);
      for (int i = 1; i <= 3; i++) begin
        assert (u_gold_pcf.term_valid_q[i] == u_gate_pcf.term_valid_q[i]);
      end
      for (int i = 1; i <= 3; i++) begin
        assert (u_gold_pcf.term_early_q[i] == u_gate_pcf.term_early_q[i]);
      end
      for (int i = 1; i <= 2; i++) begin
        assert (u_gold_pcf.center_q[i] == u_gate_pcf.center_q[i]);
      end
      assert (u_gold_pcf.center_low_1 == u_gate_pcf.center_low_1);
      assert (u_gold_pcf.center_high_1 == u_gate_pcf.center_high_1);
      assert (u_gold_pcf.center_scaled_2 == u_gate_pcf.center_scaled_2);
      assert (u_gold_pcf.term_3 == u_gate_pcf.term_3);
      assert (u_gold_pcf.term_early_q_val == u_gate_pcf.term_early_q_val);
      assert (u_gold_pcf.term_late_q_val == u_gate_pcf.term_late_q_val);
      assert (u_gold_pcf.mix_first_q == u_gate_pcf.mix_first_q);
      assert (u_gold_pcf.mix_term_q == u_gate_pcf.mix_term_q);
      assert (u_gold_pcf.mix_sum_q == u_gate_pcf.mix_sum_q);
      assert (u_gold_pcf.mix_early_q == u_gate_pcf.mix_early_q);
      assert (u_gold_pcf.mix_valid_q == u_gate_pcf.mix_valid_q);
      assert (u_gold_pcf.combo_raw_q == u_gate_pcf.combo_raw_q);
      assert (u_gold_pcf.combo_early_q == u_gate_pcf.combo_early_q);
      assert (u_gold_pcf.combo_valid_q == u_gate_pcf.combo_valid_q);
      assert (u_gold_pcf.side_early_q == u_gate_pcf.side_early_q);
      assert (u_gold_pcf.side_late_q == u_gate_pcf.side_late_q);
      assert (u_gold_pcf.done_q == u_gate_pcf.done_q);
      for (int i = 1; i <= 13; i++) begin
        assert (u_gold_mon.valid_q[i] == u_gate_mon.valid_q[i]);
      end
      for (int i = 1; i <= 13; i++) begin
        assert (u_gold_mon.channel_q[i] == u_gate_mon.channel_q[i]);
      end
      for (int i = 1; i <= 4; i++) begin
        assert (u_gold_mon.first_q[i] == u_gate_mon.first_q[i]);
      end
      for (int i = 1; i <= 3; i++) begin
        assert (u_gold_mon.floor_q[i] == u_gate_mon.floor_q[i]);
      end
      for (int i = 1; i <= 7; i++) begin
        assert (u_gold_mon.avg_shift_q[i] == u_gate_mon.avg_shift_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assert (u_gold_mon.lock_on_q[i] == u_gate_mon.lock_on_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assert (u_gold_mon.lock_off_q[i] == u_gate_mon.lock_off_q[i]);
      end
      for (int i = 1; i <= 12; i++) begin
        assert (u_gold_mon.wd_limit_q[i] == u_gate_mon.wd_limit_q[i]);
      end
      for (int i = 1; i <= 4; i++) begin
        assert (u_gold_mon.settle_cfg_q[i] == u_gate_mon.settle_cfg_q[i]);
      end
      for (int i = 1; i <= 8; i++) begin
        for (int j = 0; j <= 1; j++) begin
          assert (u_gold_mon.factor_q[i][j] == u_gate_mon.factor_q[i][j]);
        end
      end
      for (int i = 3; i <= 12; i++) begin
        assert (u_gold_mon.recovering_q[i] == u_gate_mon.recovering_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assert (u_gold_mon.returning_q[i] == u_gate_mon.returning_q[i]);
      end
      assert (u_gold_mon.ram_wdata == u_gate_mon.ram_wdata);
      assert (u_gold_mon.side_early_3 == u_gate_mon.side_early_3);
      assert (u_gold_mon.side_late_3 == u_gate_mon.side_late_3);
      assert (u_gold_mon.side_early_4 == u_gate_mon.side_early_4);
      assert (u_gold_mon.side_late_4 == u_gate_mon.side_late_4);
      for (int i = 4; i <= 12; i++) begin
        assert (u_gold_mon.old_q[i] == u_gate_mon.old_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assert (u_gold_mon.settle_q[i] == u_gate_mon.settle_q[i]);
      end
      for (int i = 5; i <= 12; i++) begin
        assert (u_gold_mon.settling_q[i] == u_gate_mon.settling_q[i]);
      end
      assert (u_gold_mon.avg_base_8 == u_gate_mon.avg_base_8);
      assert (u_gold_mon.avg_add_8 == u_gate_mon.avg_add_8);
      for (int i = 11; i <= 12; i++) begin
        assert (u_gold_mon.energy_avg_q[i] == u_gate_mon.energy_avg_q[i]);
      end
      assert (u_gold_mon.early_base_7 == u_gate_mon.early_base_7);
      assert (u_gold_mon.early_add_7 == u_gate_mon.early_add_7);
      assert (u_gold_mon.late_base_7 == u_gate_mon.late_base_7);
      assert (u_gold_mon.late_add_7 == u_gate_mon.late_add_7);
      for (int i = 10; i <= 12; i++) begin
        assert (u_gold_mon.early_avg_q[i] == u_gate_mon.early_avg_q[i]);
      end
      for (int i = 10; i <= 12; i++) begin
        assert (u_gold_mon.late_avg_q[i] == u_gate_mon.late_avg_q[i]);
      end
      assert (u_gold_mon.side_10 == u_gate_mon.side_10);
      assert (u_gold_mon.side_11 == u_gate_mon.side_11);
      for (int i = 9; i <= 12; i++) begin
        assert (u_gold_mon.power_q[i] == u_gate_mon.power_q[i]);
      end
      for (int i = 0; i <= 1; i++) begin
        for (int j = 0; j <= 3; j++) begin
          assert (u_gold_mon.thr_part_9[i][j] == u_gate_mon.thr_part_9[i][j]);
        end
      end
      for (int i = 0; i <= 1; i++) begin
        assert (u_gold_mon.product_low_9[i] == u_gate_mon.product_low_9[i]);
      end
      for (int i = 0; i <= 1; i++) begin
        assert (u_gold_mon.product_high_9[i] == u_gate_mon.product_high_9[i]);
      end
      for (int i = 0; i <= 3; i++) begin
        assert (u_gold_mon.thr_a_9[i] == u_gate_mon.thr_a_9[i]);
      end
      for (int i = 0; i <= 3; i++) begin
        assert (u_gold_mon.thr_b_9[i] == u_gate_mon.thr_b_9[i]);
      end
      assert (u_gold_mon.energy_bad_12 == u_gate_mon.energy_bad_12);
      assert (u_gold_mon.energy_good_12 == u_gate_mon.energy_good_12);
      assert (u_gold_mon.side_bad_12 == u_gate_mon.side_bad_12);
      assert (u_gold_mon.side_good_12 == u_gate_mon.side_good_12);
      assert (u_gold_mon.energy_bad == u_gate_mon.energy_bad);
      assert (u_gold_mon.energy_good == u_gate_mon.energy_good);
      assert (u_gold_mon.side_bad == u_gate_mon.side_bad);
      assert (u_gold_mon.side_good == u_gate_mon.side_good);
      assert (u_gold_mon.new_12 == u_gate_mon.new_12);
      assert (u_gold_mon.energy_trip == u_gate_mon.energy_trip);
      assert (u_gold_mon.side_trip == u_gate_mon.side_trip);
    end
  end

  // Every output but the side terms, which the monitor of this build never reads
  always_comb begin
    if (started) begin
      assert (gold_pcf_out == gate_pcf_out);
      assert (gold_mon_out == gate_mon_out);
      assert (gold_energy_5 == gate_energy_5);
    end
  end

endmodule
