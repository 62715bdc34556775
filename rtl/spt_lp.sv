// Loop processor

module spt_lp
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8,
    parameter bit VEVL_ENABLE = 1
) (
    input logic           clk,
    input logic           rst_n,
          spt_dump_if.lp  dump [NUM_ENGINES],
          spt_upd_if.lp   upd  [NUM_ENGINES],
          spt_lpcfg_if.lp cfg,
          spt_stat_if.lp  stat,
          spt_rec_if.lp   rec
);

  localparam int unsigned NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;
  localparam int unsigned ENGINE_W = CHANNEL_W - SLOT_W;
  localparam int unsigned MAX_ENGINES = 1 << ENGINE_W;
  localparam int unsigned INDEX_W = $clog2(NUM_CHANNELS);

  // Pipeline timing
  localparam int unsigned RECORD_INTERVAL = 16;
  localparam int unsigned GAP_W = $clog2(RECORD_INTERVAL);
  localparam int unsigned SLOTS = 8;
  localparam int unsigned TAG_W = $clog2(SLOTS);
  localparam int unsigned FILTER_STAGE = 18;
  localparam int unsigned RETIRE_STAGE = FILTER_STAGE + FILTER_LATENCY;
  localparam int unsigned LOCK_STAGE = RETIRE_STAGE - LOCK_LATENCY;
  localparam int unsigned POST_STAGES = RETIRE_STAGE + 1;

  // Front-end results of a dump for the monitor
  typedef struct packed {
    logic [MAG_W-1:0]          mag;
    logic signed [ANGLE_W-1:0] theta;
    logic [MAG_W-1:0]          energy_early;
    logic [MAG_W-1:0]          energy_late;
    logic [MAG_W-1:0]          side_early;
    logic [MAG_W-1:0]          side_late;
  } front_t;

  // Engine heads
  logic                            head_valid          [MAX_ENGINES];
  dump_rec_t                       head_rec            [MAX_ENGINES];
  logic        [  NUM_ENGINES-1:0] eligible;
  logic                            grant_valid;
  logic        [     ENGINE_W-1:0] grant_engine;
  logic        [      INDEX_W-1:0] sess_index;

  // Input stage and PCF vectors
  logic                            in_valid;
  lp_rec_t                         in_rec;
  held_dump_t                      in_dump;
  acc_set_t                        in_acc;
  logic        [      INDEX_W-1:0] in_index;
  logic                            in_current;
  logic                            in_started;
  logic                            in_issue;
  logic                            front_boc;
  logic        [              7:0] front_pull;
  logic        [              7:0] front_kappa;
  logic                            vec_busy;
  logic                            vec_valid;
  logic        [        TAG_W-1:0] vec_tag;
  logic        [       PASS_W-1:0] vec_pass;
  logic signed [        ACC_W-1:0] vec_re;
  logic signed [        ACC_W-1:0] vec_im;

  // Issue and entry pacing
  logic        [        GAP_W-1:0] entry_gap_q;
  logic        [        TAG_W-1:0] issue_tag;
  logic        [          TAG_W:0] inflight;

  // Configuration fetch
  logic                            fetch_valid_q;
  logic        [        TAG_W-1:0] fetch_tag_q;
  logic                            fetch_done;
  logic                            fetch_busy;
  logic                            base_valid;
  logic        [ BASE_INDEX_W-1:0] base_index;
  logic        [             31:0] base_data;
  logic                            track_valid;
  logic        [ COEF_INDEX_W-1:0] track_index;
  coef_t                           track_data;
  logic                            wide_valid;
  logic        [ COEF_INDEX_W-1:0] wide_index;
  coef_t                           wide_data;
  logic                            ext_valid;
  logic        [  EXT_INDEX_W-1:0] ext_index;
  logic        [             31:0] ext_data;

  // Enter the fixed pipeline in issue order
  logic        [        SLOTS-1:0] slot_fetched_q;
  logic        [        TAG_W-1:0] enter_tag_q;
  logic                            enter_marker;
  logic                            entry;

  // Per-record slots
  lp_rec_t                         slot_rec_q          [      SLOTS];
  held_dump_t                      slot_dump_q         [      SLOTS];
  logic                            slot_first_q        [      SLOTS];
  lp_cfg_t                         slot_cfg_q          [      SLOTS];
  coef_t                           slot_track_q        [      SLOTS] [NUM_COEF];
  coef_t                           slot_wide_q         [      SLOTS] [NUM_COEF];
  logic        [        SLOTS-1:0] slot_ready_q;
  logic        [NOISE_FLOOR_W-1:0] slot_floor_q        [      SLOTS];
  logic        [        SLOTS-1:0] slot_floor_ready_q;
  logic        [        SLOTS-1:0] slot_live_q;
  logic        [        SLOTS-1:0] slot_killed_q;
  logic        [        SLOTS-1:0] slot_front_boc_q;
  logic        [              7:0] slot_front_kappa_q  [      SLOTS];
  front_t                          slot_front_q        [      SLOTS];
  logic signed [      ANGLE_W-1:0] slot_error_q        [      SLOTS];
  logic signed [             15:0] slot_disc_q         [      SLOTS];
  mon_answer_t                     slot_answer_q       [      SLOTS];
  logic        [        SLOTS-1:0] slot_hold_q;
  logic        [        SLOTS-1:0] slot_rise_q;

  // Noise floor of each record, started when the fetch reads its NBW
  logic                            floor_valid;
  logic        [        TAG_W-1:0] floor_tag;
  logic        [NOISE_FLOOR_W-1:0] floor_out;

  // CORDIC, PCF combinations and divider
  logic                            cordic_out_valid;
  logic        [ PASS_W+TAG_W-1:0] cordic_out_id;
  logic        [        MAG_W-1:0] cordic_out_mag;
  logic signed [      ANGLE_W-1:0] cordic_out_angle;
  logic        [        TAG_W-1:0] cordic_out_tag;
  logic        [       PASS_W-1:0] cordic_out_pass;
  logic                            pcf_valid;
  logic        [        TAG_W-1:0] pcf_tag;
  front_t                          pcf_front;
  logic        [        MAG_W-1:0] pcf_early;
  logic        [        MAG_W-1:0] pcf_late;
  logic                            div_out_valid;
  logic        [        TAG_W-1:0] div_out_tag;
  logic signed [             15:0] div_out_disc;

  // Fixed pipeline
  logic                            post_valid_q        [POST_STAGES];
  logic        [        TAG_W-1:0] post_tag_q          [POST_STAGES];
  logic                            post_marker_q       [POST_STAGES];
  logic        [        TAG_W-1:0] request_tag;
  logic signed [      ANGLE_W-1:0] request_error;
  logic        [        TAG_W-1:0] filter_tag;
  logic                            filter_hold;
  coef_t                           filter_coef         [   NUM_COEF];
  logic                            filter_out_valid;
  logic signed [             31:0] filter_carrier_rate;
  logic        [             31:0] filter_code_rate;
  logic        [        TAG_W-1:0] lock_tag;
  logic        [  LOCK_TIME_W-1:0] lock_time;

  // Retirement
  logic        [        TAG_W-1:0] retire_tag;
  logic                            retire;
  logic                            retire_dump;
  logic                            retire_marker;
  logic                            unused_sess_gen;
  lp_rec_t                         retire_rec;
  logic        [      INDEX_W-1:0] retire_index;
  logic                            retire_killed;
  logic                            retire_boc;
  logic                            retire_pilot;
  logic        [              7:0] retire_window;
  mon_answer_t                     retire_answer;
  logic                            upd_valid           [NUM_ENGINES];
  nco_upd_t                        upd_out;
  logic                            stat_valid;
  lp_status_t                      stat_out;

  spt_mon_if #(
      .TAG_W(TAG_W)
  ) mon_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Records of one channel may follow each other at the record interval, because every
  // record passes the same fixed stages and each read-modify-write of channel state in
  // the monitor and the filters is shorter than the interval. The kappa of a sine-BOC dump
  // is the exception: it is read at issue and written about 70 cycles later, which the
  // two blocks between dumps of one channel cover (a checker assertion watches it).
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_head
    assign head_valid[e] = dump[e].valid;
    assign head_rec[e]   = dump[e].rec;
    assign eligible[e]   = dump[e].valid;
    assign dump[e].ready = grant_valid && (grant_engine == ENGINE_W'(e));
  end

  for (genvar e = NUM_ENGINES; e < MAX_ENGINES; e++) begin : g_absent
    assign head_valid[e] = 1'b0;
    assign head_rec[e]   = '0;
  end

  spt_lp_intake #(
      .NUM_ENGINES    (NUM_ENGINES),
      .RECORD_INTERVAL(RECORD_INTERVAL),
      .SLOTS          (SLOTS)
  ) u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .eligible    (eligible),
      .head_valid  (head_valid),
      .head_rec    (head_rec),
      .grant_valid (grant_valid),
      .grant_engine(grant_engine),
      .sess_valid  (cfg.sess_valid),
      .sess_channel(cfg.sess_channel),
      .sess_tag    (cfg.sess_tag),
      .sess_running(cfg.sess_running),
      .fetch_free  (!fetch_valid_q || fetch_done),
      .retire      (retire),
      .in_valid    (in_valid),
      .in_current  (in_current),
      .in_rec      (in_rec),
      .in_dump     (in_dump),
      .in_acc      (in_acc),
      .in_started  (in_started),
      .in_issue    (in_issue),
      .issue_tag   (issue_tag),
      .inflight    (inflight)
  );

  assign in_index = INDEX_W'(in_rec.channel);
  assign sess_index = INDEX_W'(cfg.sess_channel);

  // A dump uses the kappa left by the one before, the pull-in kappa on the first of a session
  assign mon_bus.front_channel = in_rec.channel;
  assign front_kappa = in_started ? mon_bus.front_kappa : front_pull;

  spt_lp_vec #(
      .VEVL_ENABLE(VEVL_ENABLE),
      .TAG_W      (TAG_W)
  ) u_vec (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (in_issue && (in_rec.kind == REC_DUMP)),
      .start_tag  (issue_tag),
      .start_acc  (in_acc),
      .start_kappa(front_boc ? front_kappa : '0),
      .busy       (vec_busy),
      .out_valid  (vec_valid),
      .out_tag    (vec_tag),
      .out_pass   (vec_pass),
      .out_re     (vec_re),
      .out_im     (vec_im)
  );

  // Pace entries into the fixed pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_gap_q <= GAP_W'(RECORD_INTERVAL - 1);
    end else begin
      if (entry) begin
        entry_gap_q <= '0;
      end else if (entry_gap_q != GAP_W'(RECORD_INTERVAL - 1)) begin
        entry_gap_q <= entry_gap_q + 1'b1;
      end
    end
  end

  // Kill the records in flight of a channel whose session changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live_q   <= '0;
      slot_killed_q <= '0;
    end else begin
      if (retire) begin
        slot_live_q[retire_tag] <= 1'b0;
      end
      for (int t = 0; t < SLOTS; t++) begin
        if (cfg.sess_valid && slot_live_q[t]
            && (INDEX_W'(slot_rec_q[t].channel) == sess_index)) begin
          slot_killed_q[t] <= 1'b1;
        end
      end
      if (in_issue) begin
        slot_live_q[issue_tag]   <= 1'b1;
        slot_killed_q[issue_tag] <= cfg.sess_valid && (sess_index == in_index);
      end
    end
  end

  spt_lp_fetch #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_valid  (cfg.cfg_valid),
      .cfg_channel(cfg.cfg_channel),
      .cfg_bank   (cfg.cfg_bank),
      .cfg_word   (cfg.cfg_word),
      .cfg_data   (cfg.cfg_data),
      .rd_start   (in_issue),
      .rd_channel (in_rec.channel),
      .rd_bank    (in_rec.gen[0]),
      .rd_busy    (fetch_busy),
      .front_boc  (front_boc),
      .front_pull (front_pull),
      .base_valid (base_valid),
      .base_index (base_index),
      .base_data  (base_data),
      .track_valid(track_valid),
      .track_index(track_index),
      .track_data (track_data),
      .wide_valid (wide_valid),
      .wide_index (wide_index),
      .wide_data  (wide_data),
      .ext_valid  (ext_valid),
      .ext_index  (ext_index),
      .ext_data   (ext_data)
  );

  // Track the fetch, then enter records in issue order once fetched and, for dumps, measured
  assign fetch_done = fetch_valid_q && !fetch_busy;
  assign enter_marker = slot_rec_q[enter_tag_q].kind == REC_MARKER;
  assign entry = slot_fetched_q[enter_tag_q]
              && (enter_marker || (slot_ready_q[enter_tag_q] && slot_floor_ready_q[enter_tag_q]))
              && (entry_gap_q == GAP_W'(RECORD_INTERVAL - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q  <= 1'b0;
      slot_fetched_q <= '0;
      enter_tag_q    <= '0;
    end else begin
      if (in_issue) begin
        fetch_valid_q <= 1'b1;
      end else if (fetch_done) begin
        fetch_valid_q <= 1'b0;
      end
      if (in_issue) begin
        slot_fetched_q[issue_tag] <= 1'b0;
      end
      if (fetch_done) begin
        slot_fetched_q[fetch_tag_q] <= 1'b1;
      end
      if (entry) begin
        slot_fetched_q[enter_tag_q] <= 1'b0;
        enter_tag_q                 <= enter_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_issue) begin
      fetch_tag_q <= issue_tag;
    end
  end

  // Fill the slot of the record being fetched
  always_ff @(posedge clk) begin
    if (in_issue) begin
      slot_rec_q[issue_tag]         <= in_rec;
      slot_dump_q[issue_tag]        <= in_dump;
      slot_first_q[issue_tag]       <= !in_started;
      slot_front_boc_q[issue_tag]   <= front_boc;
      slot_front_kappa_q[issue_tag] <= front_kappa;
    end
    if (base_valid || ext_valid) begin
      slot_cfg_q[fetch_tag_q] <= take_ext(
          take_base(
              slot_cfg_q[fetch_tag_q], base_valid, base_index, base_data
          ),
          ext_valid,
          ext_index,
          ext_data
      );
    end
    if (track_valid) begin
      slot_track_q[fetch_tag_q][track_index] <= track_data;
    end
    if (wide_valid) begin
      slot_wide_q[fetch_tag_q][wide_index] <= wide_data;
    end
  end

  // The noise floor goes to the monitor with the record, because the monitor's first dump of a
  // session needs it as early as the prompt power
  spt_mon_floor #(
      .ID_W(TAG_W)
  ) u_floor (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (base_valid && (base_index == BASE_MON3)),
      .in_id       (fetch_tag_q),
      .in_nsamp    (slot_dump_q[fetch_tag_q].nsamp),
      .in_power_ref(slot_dump_q[fetch_tag_q].power_ref),
      .in_nbw      (base_data[NBW_W-1:0]),
      .out_valid   (floor_valid),
      .out_id      (floor_tag),
      .out_floor   (floor_out)
  );

  always_ff @(posedge clk) begin
    if (floor_valid) begin
      slot_floor_q[floor_tag] <= floor_out;
    end
  end

  // Magnitudes and angles of the PCF vectors, one a cycle
  spt_lp_cordic #(
      .ID_W(PASS_W + TAG_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vec_valid),
      .in_id    ({vec_tag, vec_pass}),
      .in_re    (vec_re),
      .in_im    (vec_im),
      .out_valid(cordic_out_valid),
      .out_id   (cordic_out_id),
      .out_mag  (cordic_out_mag),
      .out_angle(cordic_out_angle)
  );

  assign {cordic_out_tag, cordic_out_pass} = cordic_out_id;

  spt_lp_pcf #(
      .VEVL_ENABLE(VEVL_ENABLE),
      .TAG_W      (TAG_W)
  ) u_pcf (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_valid    (cordic_out_valid),
      .cordic_tag      (cordic_out_tag),
      .cordic_pass     (cordic_out_pass),
      .cordic_mag      (cordic_out_mag),
      .cordic_angle    (cordic_out_angle),
      .cordic_kappa    (slot_front_kappa_q[cordic_out_tag]),
      .cordic_boc      (slot_front_boc_q[cordic_out_tag]),
      .out_valid       (pcf_valid),
      .out_tag         (pcf_tag),
      .out_prompt      (pcf_front.mag),
      .out_theta       (pcf_front.theta),
      .out_early       (pcf_early),
      .out_late        (pcf_late),
      .out_energy_early(pcf_front.energy_early),
      .out_energy_late (pcf_front.energy_late),
      .out_side_early  (pcf_front.side_early),
      .out_side_late   (pcf_front.side_late)
  );

  spt_lp_div #(
      .ID_W(TAG_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pcf_valid),
      .in_id    (pcf_tag),
      .in_early (pcf_early),
      .in_late  (pcf_late),
      .out_valid(div_out_valid),
      .out_id   (div_out_tag),
      .out_disc (div_out_disc)
  );

  // Collect the front results, the discriminator and the monitor answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready_q       <= '0;
      slot_floor_ready_q <= '0;
    end else begin
      if (in_issue) begin
        slot_ready_q[issue_tag]       <= 1'b0;
        slot_floor_ready_q[issue_tag] <= 1'b0;
      end
      if (pcf_valid) begin
        slot_ready_q[pcf_tag] <= 1'b1;
      end
      if (floor_valid) begin
        slot_floor_ready_q[floor_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pcf_valid) begin
      slot_front_q[pcf_tag] <= pcf_front;
    end
    if (div_out_valid) begin
      slot_disc_q[div_out_tag] <= div_out_disc;
    end
    if (post_valid_q[0]) begin
      slot_error_q[request_tag] <= request_error;
    end
    if (mon_bus.rsp_valid) begin
      slot_answer_q[mon_bus.rsp_tag] <= '{
          code_lock: mon_bus.rsp_code_lock,
          carrier_lock: mon_bus.rsp_carrier_lock,
          cn0: mon_bus.rsp_cn0,
          sat: mon_bus.rsp_sat,
          side_peak: mon_bus.rsp_side_peak,
          slip: mon_bus.rsp_slip,
          recovery: mon_bus.rsp_recovery,
          step: mon_bus.rsp_step,
          failed: mon_bus.rsp_failed,
          kappa: mon_bus.rsp_kappa
      };
      slot_hold_q[mon_bus.rsp_tag] <= mon_bus.rsp_hold;
      slot_rise_q[mon_bus.rsp_tag] <= mon_bus.rsp_lock_rise;
    end
  end

  // Fixed pipeline from entry to retirement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < POST_STAGES; s++) begin
        post_valid_q[s] <= 1'b0;
      end
    end else begin
      post_valid_q[0] <= entry;
      for (int s = 1; s < POST_STAGES; s++) begin
        post_valid_q[s] <= post_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    post_tag_q[0]    <= enter_tag_q;
    post_marker_q[0] <= enter_marker;
    for (int s = 1; s < POST_STAGES; s++) begin
      post_tag_q[s]    <= post_tag_q[s-1];
      post_marker_q[s] <= post_marker_q[s-1];
    end
  end

  // Phase error, then the monitor request
  assign request_tag = post_tag_q[0];
  assign request_error = slot_cfg_q[request_tag].pilot ? slot_front_q[request_tag].theta
                                                      : costas_wrap(
      slot_front_q[request_tag].theta
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mon_bus.req_valid <= 1'b0;
    end else begin
      mon_bus.req_valid <= post_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    mon_bus.req_marker       <= post_marker_q[0];
    mon_bus.req_tag          <= request_tag;
    mon_bus.req_channel      <= slot_rec_q[request_tag].channel;
    mon_bus.req_first        <= slot_first_q[request_tag];
    mon_bus.req_boc          <= slot_cfg_q[request_tag].boc;
    mon_bus.req_mag          <= slot_front_q[request_tag].mag;
    mon_bus.req_energy_early <= slot_front_q[request_tag].energy_early;
    mon_bus.req_energy_late  <= slot_front_q[request_tag].energy_late;
    mon_bus.req_side_early   <= slot_front_q[request_tag].side_early;
    mon_bus.req_side_late    <= slot_front_q[request_tag].side_late;
    mon_bus.req_phase_error  <= request_error;
    mon_bus.req_nsamp        <= slot_dump_q[request_tag].nsamp;
    mon_bus.req_floor        <= slot_floor_q[request_tag];
    mon_bus.req_cn0_offset   <= slot_cfg_q[request_tag].cn0_offset;
    mon_bus.req_sat          <= slot_dump_q[request_tag].sat;
    mon_bus.req_sig_thr      <= slot_cfg_q[request_tag].sig_thr;
    mon_bus.req_avg_shift    <= slot_cfg_q[request_tag].avg_shift;
    mon_bus.req_slip_shift   <= slot_cfg_q[request_tag].slip_shift;
    mon_bus.req_lock_on      <= slot_cfg_q[request_tag].lock_on;
    mon_bus.req_lock_off     <= slot_cfg_q[request_tag].lock_off;
    mon_bus.req_pli_thr      <= slot_cfg_q[request_tag].pli_thr;
    mon_bus.req_slip_thr     <= slot_cfg_q[request_tag].slip_thr;
    mon_bus.req_boc_cfg      <= slot_cfg_q[request_tag].boc_cfg;
  end

  spt_mon #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TAG_W       (TAG_W),
      .VEVL_ENABLE (VEVL_ENABLE)
  ) u_mon (
      .clk  (clk),
      .rst_n(rst_n),
      .mon  (mon_bus)
  );

  // Filters with the set that carrier lock selects, the wide set in recovery
  assign filter_tag  = post_tag_q[FILTER_STAGE];
  assign filter_hold = slot_hold_q[filter_tag];

  always_comb begin
    for (int k = 0; k < NUM_COEF; k++) begin
      filter_coef[k] = (slot_answer_q[filter_tag].carrier_lock && !filter_hold)
                     ? slot_track_q[filter_tag][k] : slot_wide_q[filter_tag][k];
    end
  end

  spt_lp_filt #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_filt (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (post_valid_q[FILTER_STAGE] && !post_marker_q[FILTER_STAGE]),
      .in_channel      (slot_rec_q[filter_tag].channel),
      .in_first        (slot_first_q[filter_tag]),
      .in_pilot        (slot_cfg_q[filter_tag].pilot),
      .in_theta        (slot_front_q[filter_tag].theta),
      .in_phase_error  (slot_error_q[filter_tag]),
      .in_disc         (slot_disc_q[filter_tag]),
      .in_hold         (filter_hold),
      .in_carrier_rate (slot_rec_q[filter_tag].carrier_rate),
      .in_coef         (filter_coef),
      .in_aid_scale    (slot_cfg_q[filter_tag].aid_scale),
      .in_code_nominal (slot_cfg_q[filter_tag].code_nominal),
      .out_valid       (filter_out_valid),
      .out_carrier_rate(filter_carrier_rate),
      .out_code_rate   (filter_code_rate)
  );

  // Lock time of markers, ready at retirement
  assign lock_tag = post_tag_q[LOCK_STAGE];

  spt_lp_lock #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (post_valid_q[LOCK_STAGE]),
      .in_marker   (post_marker_q[LOCK_STAGE]),
      .in_channel  (slot_rec_q[lock_tag].channel),
      .in_sample   (slot_rec_q[lock_tag].sample),
      .in_code_lock(slot_answer_q[lock_tag].code_lock),
      .in_lock_rise(slot_rise_q[lock_tag]),
      .lock_time   (lock_time)
  );

  // Retire: write the outputs unless a session change killed the record
  assign retire_tag = post_tag_q[RETIRE_STAGE];
  assign retire = post_valid_q[RETIRE_STAGE];
  assign retire_dump = filter_out_valid;
  assign retire_rec = slot_rec_q[retire_tag];
  assign retire_marker = retire && (retire_rec.kind == REC_MARKER);
  assign retire_index = INDEX_W'(retire_rec.channel);
  assign retire_killed = slot_killed_q[retire_tag]
                      || (cfg.sess_valid && (sess_index == retire_index));

  assign retire_boc = slot_cfg_q[retire_tag].boc;
  assign retire_pilot = slot_cfg_q[retire_tag].pilot;
  assign retire_window = slot_cfg_q[retire_tag].boc_cfg.window;
  assign retire_answer = slot_answer_q[retire_tag];

  spt_lp_retire #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .dump_valid  (retire_dump && !retire_killed),
      .marker_valid(retire_marker && !retire_killed),
      .record      (retire_rec),
      .boc         (retire_boc),
      .pilot       (retire_pilot),
      .window      (retire_window),
      .answer      (retire_answer),
      .carrier_rate(filter_carrier_rate),
      .code_rate   (filter_code_rate),
      .lock_time   (lock_time),
      .sess_valid  (cfg.sess_valid),
      .sess_channel(cfg.sess_channel),
      .upd_valid   (upd_valid),
      .upd         (upd_out),
      .stat_valid  (stat_valid),
      .status      (stat_out),
      .rec_valid   (rec.valid),
      .rec         (rec.rec)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_upd
    assign upd[e].valid = upd_valid[e];
    assign upd[e].upd   = upd_out;
  end

  // The generation of a session notice is not needed here
  assign unused_sess_gen = ^cfg.sess_gen;

  assign stat.valid      = stat_valid;
  assign stat.status     = stat_out;

endmodule
