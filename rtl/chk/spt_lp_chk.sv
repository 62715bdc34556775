// Loop processor checker

module spt_lp_chk
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES     = 8,
    parameter int unsigned MAX_ENGINES     = 8,
    parameter int unsigned RECORD_INTERVAL = 16,
    parameter int unsigned SLOTS           = 8,
    parameter int unsigned TAG_W           = 3
) (
    input logic clk,
    input logic rst_n,

    // dump streams
    input logic                             head_valid  [MAX_ENGINES],
    input dump_rec_t                        head_rec    [MAX_ENGINES],
    input logic                             grant_valid,
    input logic      [CHANNEL_W-SLOT_W-1:0] grant_engine,
    input logic                             take,

    // input stage and issue
    input logic                 in_valid,
    input logic                 in_current,
    input logic                 in_issue,
    input logic [    TAG_W-1:0] issue_tag,
    input logic [      TAG_W:0] inflight,
    input logic                 issue_dump,
    input logic                 issue_boc,
    input logic [CHANNEL_W-1:0] issue_channel,
    input logic                 vec_busy,

    // configuration fetch
    input logic cfg_write,
    input logic fetch_valid,
    input logic fetch_done,
    input logic entry,

    // results into the slots
    input logic                 div_valid,
    input logic [    TAG_W-1:0] div_tag,
    input logic                 mon_req_valid,
    input logic                 mon_req_marker,
    input logic [    TAG_W-1:0] mon_req_tag,
    input logic [CHANNEL_W-1:0] mon_req_channel,
    input logic                 mon_req_first,
    input logic                 mon_req_boc,
    input logic [          7:0] mon_req_lock_on,
    input logic                 mon_rsp_valid,
    input logic                 mon_rsp_recovery,
    input logic                 mon_rsp_side_peak,
    input logic [    TAG_W-1:0] mon_rsp_tag,
    input logic                 mon_dump_answer,
    input logic                 mon_rsp_hold,
    input logic                 mon_rsp_code_lock,
    input logic                 filter_in_valid,
    input logic [    TAG_W-1:0] filter_tag,
    input logic                 filter_out_valid,

    // retirement and outputs
    input logic                        retire,
    input logic                        retire_marker,
    input logic                        retire_killed,
    input logic [           TAG_W-1:0] retire_tag,
    input logic [CHANNEL_W-SLOT_W-1:0] retire_engine,
    input logic                        upd_valid    [NUM_ENGINES],
    input logic                        stat_valid,
    input logic                        rec_valid
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned FETCH_READS = NUM_COEF;
  localparam int unsigned SESSION_WINDOW = 400;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;

  logic                    dump_ready     [ MAX_ENGINES];
  logic [ NUM_ENGINES-1:0] upd_vector;
  logic                    in_waiting;
  logic [     COUNT_W-1:0] since_issue_q;
  logic [     COUNT_W-1:0] stolen_q;
  logic                    issued_once_q;
  logic [     COUNT_W-1:0] fetch_cycles_q;
  logic [     COUNT_W-1:0] fetch_writes_q;
  logic [       SLOTS-1:0] live_q;
  logic [       SLOTS-1:0] disc_seen_q;
  logic [       SLOTS-1:0] mon_seen_q;
  logic [       SLOTS-1:0] boc_dump_q;
  logic [   CHANNEL_W-1:0] channel_q      [       SLOTS];

  // Cycle of each record's transfer from its engine
  logic [      TIME_W-1:0] now_q;
  logic [      TIME_W-1:0] taken_at_q;
  logic [      TIME_W-1:0] slot_taken_q   [       SLOTS];

  // Dumps in the monitor, and dumps since each channel's session start or last return from a sweep
  logic [   CHANNEL_W-1:0] mon_channel_q  [       SLOTS];
  logic                    mon_first_q    [       SLOTS];
  logic                    mon_boc_q      [       SLOTS];
  logic [     COUNT_W-1:0] mon_lock_on_q  [       SLOTS];
  logic [NUM_CHANNELS-1:0] recovering_q;
  logic [     COUNT_W-1:0] since_start_q  [NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] reached_q;
  logic [   CHANNEL_W-1:0] answer_channel;
  logic                    answer_first;
  logic                    answer_return;
  logic [       COUNT_W:0] answer_index;
  logic                    answer_reached;
  logic                    answer_early;

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_ready
    assign dump_ready[e] = grant_valid && (grant_engine == (CHANNEL_W - SLOT_W)'(e));
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_upd
    assign upd_vector[e] = upd_valid[e];
  end

  assign in_waiting = in_valid && in_current;

  // The pipeline is paced to one record in RECORD_INTERVAL cycles, 16 or better
  a_interval :
  assert property (@(posedge clk) RECORD_INTERVAL <= 16);

  // An engine holds a record until it is taken, and records stay with their engine
  // The hold condition and the head of the last cycle are registered here, because a sampled
  // value of a signal declared in a generate loop is not kept per iteration by every simulator.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_stream
    dump_rec_t head;
    dump_rec_t head_q;
    logic      held_q;
    assign head = head_rec[e];

    // Keep the head and its hold condition of the last cycle
    always_ff @(posedge clk) begin
      head_q <= head;
      held_q <= rst_n && head_valid[e] && !dump_ready[e];
    end

    a_dump_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> head_valid[e] && (head == head_q));
    a_dump_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[e] |-> head.channel[CHANNEL_W-1:SLOT_W] == (CHANNEL_W - SLOT_W)'(e));
  end

  // One engine at a time, only into a free input stage, and the head is taken
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !in_valid);
  a_grant_takes :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> take);
  a_grant_gap :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !grant_valid);

  // Issues and entries are spaced by the record interval, slots never overflow
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_issue |=> !in_issue [* (RECORD_INTERVAL - 1)]);
  a_entry_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) entry |=> !entry [* (RECORD_INTERVAL - 1)]);
  a_mon_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_req_valid |=> !mon_req_valid [* (RECORD_INTERVAL - 1)]);
  a_filter_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_in_valid |=> !filter_in_valid [* (RECORD_INTERVAL - 1)]);
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= (TAG_W + 1)'(SLOTS));
  a_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) in_issue |-> !live_q[issue_tag]);

  // A waiting record is issued within the interval unless writes took RAM cycles
  a_record_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_waiting && !in_issue && issued_once_q
      |-> since_issue_q < COUNT_W'(RECORD_INTERVAL) + stolen_q);
  a_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_waiting && !fetch_valid |-> inflight < (TAG_W + 1)'(SLOTS));
  a_fetch_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_done |-> fetch_cycles_q <= COUNT_W'(FETCH_READS + 2) + fetch_writes_q);

  // The discriminator and the monitor answer before the filters read them
  a_disc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_in_valid |-> disc_seen_q[filter_tag] && mon_seen_q[filter_tag]);
  a_marker_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire && retire_marker |-> mon_seen_q[retire_tag]);
  a_filter_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_out_valid == (retire && !retire_marker));

  // Outputs follow every retirement at once and never wait
  a_upd_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(upd_vector));
  a_dump_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire && !retire_marker && !retire_killed |=> stat_valid
      && upd_vector[$past(
      retire_engine
  )]);
  // The record queue may send an older record in the cycle after, so only the update and status
  // of a killed record are judged here
  a_killed_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire && retire_killed |=> !stat_valid && (upd_vector == '0));
  a_rec_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid [* (REC_BEATS - 1)]);


  // A session event is judged against every record within a bounded time of its transfer, so
  // that a record transferred earlier always belongs to the old session
  a_session_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> now_q - slot_taken_q[retire_tag] < TIME_W'(SESSION_WINDOW));

  // The PCF vectors of one dump are through before the next dump starts
  a_vec_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_issue && issue_dump |-> !vec_busy);

  // Dumps of one sine-BOC channel are far enough apart that kappa and recovery state settle
  for (genvar t = 0; t < SLOTS; t++) begin : g_boc_apart
    a_boc_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_issue && issue_dump && issue_boc && live_q[t] && boc_dump_q[t]
        |-> channel_q[t] != issue_channel);
  end

  // No code lock is reported on a dump that a recovery holds
  a_no_lock_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_dump_answer && mon_rsp_hold |-> !mon_rsp_code_lock);

  // Code lock and the energy test start again at a session's first dump and at the dump that
  // ends a sweep. From there until a dump's count reaches its LOCK_ON, no lock is reported, and
  // sine-BOC dumps carry the side-peak flag. Generations can change LOCK_ON in between, so any
  // dump that reached its own LOCK_ON ends the check until the next restart.
  a_no_lock_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_dump_answer && answer_early |-> !mon_rsp_code_lock);
  a_side_peak_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_dump_answer && answer_early && mon_boc_q[mon_rsp_tag] |-> mon_rsp_side_peak);

  assign answer_channel = mon_channel_q[mon_rsp_tag];
  assign answer_first = mon_first_q[mon_rsp_tag];
  assign answer_return = !answer_first && recovering_q[answer_channel] && !mon_rsp_recovery;
  assign answer_index = answer_first ? (COUNT_W + 1)'(1) : {1'b0, since_start_q[answer_channel]} + 1'b1;
  assign answer_reached = (answer_index >= {1'b0, mon_lock_on_q[mon_rsp_tag]})
      || (!answer_first && reached_q[answer_channel]);
  assign answer_early = answer_return || !answer_reached;

  always_ff @(posedge clk) begin
    if (mon_req_valid && !mon_req_marker) begin
      mon_channel_q[mon_req_tag] <= mon_req_channel;
      mon_first_q[mon_req_tag]   <= mon_req_first;
      mon_boc_q[mon_req_tag]     <= mon_req_boc;
      mon_lock_on_q[mon_req_tag] <= mon_req_lock_on;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovering_q <= '0;
      reached_q    <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        since_start_q[c] <= '1;
      end
    end else if (mon_dump_answer) begin
      recovering_q[answer_channel] <= mon_rsp_recovery;
      if (answer_return) begin
        since_start_q[answer_channel] <= '0;
        reached_q[answer_channel]     <= 1'b0;
      end else begin
        since_start_q[answer_channel] <= answer_index[COUNT_W] ? '1 : answer_index[COUNT_W-1:0];
        reached_q[answer_channel]     <= answer_reached;
      end
    end
  end

  // Count cycles since the last issue and RAM cycles that writes took
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_issue_q  <= '0;
      stolen_q       <= '0;
      issued_once_q  <= 1'b0;
      fetch_cycles_q <= '0;
      fetch_writes_q <= '0;
    end else begin
      if (in_issue) begin
        since_issue_q <= 8'd1;
        stolen_q      <= '0;
        issued_once_q <= 1'b1;
      end else begin
        if (since_issue_q != '1) begin
          since_issue_q <= since_issue_q + 1'b1;
        end
        if (cfg_write && (stolen_q != '1)) begin
          stolen_q <= stolen_q + 1'b1;
        end
      end
      if (in_issue || fetch_done) begin
        fetch_cycles_q <= '0;
        fetch_writes_q <= '0;
      end else if (fetch_valid) begin
        fetch_cycles_q <= fetch_cycles_q + 1'b1;
        fetch_writes_q <= fetch_writes_q + COUNT_W'(cfg_write);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_issue) begin
      channel_q[issue_tag]    <= issue_channel;
      slot_taken_q[issue_tag] <= taken_at_q;
    end
    if (take) begin
      taken_at_q <= now_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Track the records in flight and the results they have
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q      <= '0;
      boc_dump_q  <= '0;
      disc_seen_q <= '0;
      mon_seen_q  <= '0;
    end else begin
      if (retire) begin
        live_q[retire_tag] <= 1'b0;
      end
      if (div_valid) begin
        disc_seen_q[div_tag] <= 1'b1;
      end
      if (mon_rsp_valid) begin
        mon_seen_q[mon_rsp_tag] <= 1'b1;
      end
      if (in_issue) begin
        boc_dump_q[issue_tag]  <= issue_dump && issue_boc;
        live_q[issue_tag]      <= 1'b1;
        disc_seen_q[issue_tag] <= 1'b0;
        mon_seen_q[issue_tag]  <= 1'b0;
      end
    end
  end

endmodule
