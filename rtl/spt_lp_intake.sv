// Record intake of the loop processor

module spt_lp_intake
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8,
    parameter int unsigned RECORD_INTERVAL = 16,
    parameter int unsigned SLOTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Heads of the dump streams
    input  logic      [     NUM_ENGINES-1:0] eligible,
    input  logic                             head_valid  [1 << (CHANNEL_W - SLOT_W)],
    input  dump_rec_t                        head_rec    [1 << (CHANNEL_W - SLOT_W)],
    output logic                             grant_valid,
    output logic      [CHANNEL_W-SLOT_W-1:0] grant_engine,

    // Session events
    input logic                 sess_valid,
    input logic [CHANNEL_W-1:0] sess_channel,
    input logic [SESSION_W-1:0] sess_tag,
    input logic                 sess_running,

    // The fetch can start, a slot is freed
    input logic fetch_free,
    input logic retire,

    // The record waiting for issue, and its issue
    output logic                           in_valid,
    output logic                           in_current,
    output lp_rec_t                        in_rec,
    output held_dump_t                     in_dump,
    output acc_set_t                       in_acc,
    output logic                           in_started,
    output logic                           in_issue,
    output logic       [$clog2(SLOTS)-1:0] issue_tag,
    output logic       [  $clog2(SLOTS):0] inflight
);

  localparam int unsigned NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;
  localparam int unsigned INDEX_W = $clog2(NUM_CHANNELS);
  localparam int unsigned GAP_W = $clog2(RECORD_INTERVAL);
  localparam int unsigned TAG_W = $clog2(SLOTS);

  logic                         take;
  dump_rec_t                    taken;
  logic      [     INDEX_W-1:0] in_index;
  logic      [     INDEX_W-1:0] sess_index;
  logic                         in_drop;
  logic                         issue_open;
  logic      [       GAP_W-1:0] issue_gap_q;
  logic      [   SESSION_W-1:0] session_q   [NUM_CHANNELS];
  logic      [NUM_CHANNELS-1:0] running_q;
  logic      [NUM_CHANNELS-1:0] started_q;

  spt_lp_arb #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (eligible),
      .enable      ((!in_valid || in_issue || in_drop) && !grant_valid),
      .grant_valid (grant_valid),
      .grant_engine(grant_engine)
  );

  assign take = grant_valid && head_valid[grant_engine];
  assign taken = head_rec[grant_engine];

  // Check the session, then issue when the pacing, a slot and the fetch allow
  assign in_index = INDEX_W'(in_rec.channel);
  assign issue_open = issue_gap_q == GAP_W'(RECORD_INTERVAL - 1);
  assign in_current = running_q[in_index] && (session_q[in_index] == in_rec.session);
  assign in_drop = in_valid && !in_current;
  assign in_issue = in_valid && in_current && fetch_free && issue_open
                 && (inflight < (TAG_W + 1)'(SLOTS));
  assign in_started = started_q[in_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (take) begin
        in_valid <= 1'b1;
      end else if (in_drop || in_issue) begin
        in_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_rec <= '{
          kind: taken.kind,
          channel: taken.channel,
          session: taken.session,
          gen: taken.gen,
          sample : taken.sample,
          code_rate: taken.code_rate,
          carrier_rate: taken.carrier_rate,
          code_chip: taken.code_chip,
          code_frac: taken.code_frac,
          carrier_phase: taken.carrier_phase,
          carrier_cycles: taken.carrier_cycles,
          sec_index: taken.sec_index,
          corr_count: taken.corr_count
      };
      in_dump <= '{sat: |taken.sat, nsamp: taken.nsamp, power_ref: taken.power_ref};
      in_acc <= taken.acc;
    end
  end

  // Pace issues and count the slots in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_gap_q <= GAP_W'(RECORD_INTERVAL - 1);
      issue_tag   <= '0;
      inflight    <= '0;
    end else begin
      if (in_issue) begin
        issue_gap_q <= '0;
      end else if (issue_gap_q != GAP_W'(RECORD_INTERVAL - 1)) begin
        issue_gap_q <= issue_gap_q + 1'b1;
      end
      if (in_issue) begin
        issue_tag <= issue_tag + 1'b1;
      end
      inflight <= inflight + (TAG_W + 1)'(in_issue) - (TAG_W + 1)'(retire);
    end
  end

  // Keep sessions, running flags and first-dump state per channel
  assign sess_index = INDEX_W'(sess_channel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        session_q[c] <= '0;
      end
      running_q <= '0;
      started_q <= '0;
    end else begin
      // The next dump of the session finds the state of this one
      if (in_issue && (in_rec.kind == REC_DUMP)) begin
        started_q[in_index] <= 1'b1;
      end

      // A session change restarts the channel's state
      if (sess_valid) begin
        session_q[sess_index] <= sess_tag;
        running_q[sess_index] <= sess_running;
        started_q[sess_index] <= 1'b0;
      end
    end
  end

endmodule
