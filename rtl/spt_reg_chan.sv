// Channel state, engine events and session notices

module spt_reg_chan
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic clk,
    input logic rst_n,

    // engine events and loop processor status
    input logic       evt_valid [MAX_ENGINES],
    input eng_event_t evt       [MAX_ENGINES],
    input logic       stat_valid,
    input lp_status_t stat,

    // updates from the command sequencer
    input logic                        upd_valid,
    input chan_upd_e                   upd_kind,
    input logic        [CHANNEL_W-1:0] upd_channel,
    input cause_e                      upd_cause,
    input chan_fixed_t                 upd_fixed,

    // state of the sequencer's channel
    input  logic        [CHANNEL_W-1:0] sel_channel,
    output logic                        sel_running,
    output logic                        sel_busy,
    output logic                        sel_committed,
    output logic                        sel_notify,
    output logic        [SESSION_W-1:0] sel_session,
    output logic        [    GEN_W-1:0] sel_gen,
    output chan_fixed_t                 sel_fixed,

    // channels to stop after a failed recovery
    output logic                 kill_valid,
    output logic [CHANNEL_W-1:0] kill_channel,
    input  logic                 kill_ack,

    // register reads
    input  logic [ CHANNEL_W-1:0] rd_channel,
    output logic [AXI_DATA_W-1:0] rd_status,
    output logic [AXI_DATA_W-1:0] rd_lock,
    output logic                  rd_busy,

    // interrupt causes
    output logic [NUM_CHANNELS_MAX-1:0] chan_event_set,
    output logic                        parity_set,
    output logic                        overrun_set,

    // session notices to the loop processor
    output logic                 sess_valid,
    output logic [CHANNEL_W-1:0] sess_channel,
    output logic [SESSION_W-1:0] sess_tag,
    output logic                 sess_running,
    output logic [    GEN_W-1:0] sess_gen
);

  localparam int unsigned NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;

  logic                               running     [NUM_CHANNELS_MAX];
  logic                               busy        [NUM_CHANNELS_MAX];
  logic                               committed   [NUM_CHANNELS_MAX];
  logic        [       SESSION_W-1:0] session     [NUM_CHANNELS_MAX];
  logic        [           GEN_W-1:0] gen         [NUM_CHANNELS_MAX];
  cause_e                             cause       [NUM_CHANNELS_MAX];
  chan_fixed_t                        fixed       [NUM_CHANNELS_MAX];
  chan_lock_t                         lock        [NUM_CHANNELS_MAX];

  logic        [NUM_CHANNELS_MAX-1:0] notify_vec;
  logic        [NUM_CHANNELS_MAX-1:0] kill_vec;
  logic        [NUM_CHANNELS_MAX-1:0] stop_vec;

  logic                               notify_any;
  logic        [       CHANNEL_W-1:0] notify_pick;

  // Lowest set bit of a channel vector, found in groups of eight
  function automatic logic [SLOT_W-1:0] lowest_of_eight(input logic [CHANNELS_PER_ENGINE-1:0] bits);
    logic [SLOT_W-1:0] pick;
    pick = '0;
    for (int i = CHANNELS_PER_ENGINE - 1; i >= 0; i--) begin
      if (bits[i]) begin
        pick = SLOT_W'(i);
      end
    end
    return pick;
  endfunction

  function automatic logic [CHANNEL_W-1:0] lowest_channel(input logic [NUM_CHANNELS_MAX-1:0] vec);
    logic [MAX_ENGINES-1:0] group_any;
    logic [ENGINE_W-1:0] group;
    for (int g = 0; g < MAX_ENGINES; g++) begin
      group_any[g] = |vec[g*CHANNELS_PER_ENGINE+:CHANNELS_PER_ENGINE];
    end
    group = lowest_of_eight(group_any);
    return {group, lowest_of_eight(vec[group*CHANNELS_PER_ENGINE+:CHANNELS_PER_ENGINE])};
  endfunction

  assign notify_any  = |notify_vec;
  assign notify_pick = lowest_channel(notify_vec);

  for (genvar c = 0; c < NUM_CHANNELS_MAX; c++) begin : g_chan
    if (c < NUM_CHANNELS) begin : g_used
      localparam int unsigned ENGINE = c >> SLOT_W;
      localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(c);
      localparam logic [CHANNEL_W-1:0] CHANNEL = CHANNEL_W'(c);

      logic                        running_q;
      logic                        busy_q;
      logic                        committed_q;
      logic        [SESSION_W-1:0] session_q;
      logic        [    GEN_W-1:0] gen_q;
      cause_e                      cause_q;
      chan_fixed_t                 fixed_q;
      chan_lock_t                  lock_q;
      logic                        notify_q;
      logic                        kill_q;

      logic                        seq_hit;
      logic                        seq_resession;
      logic                        seq_commit;
      logic                        stat_hit;
      logic                        evt_stop;
      logic                        fail_stop;
      logic                        stop;

      assign seq_hit = upd_valid && (upd_channel == CHANNEL);
      assign seq_resession = seq_hit && ((upd_kind == UPD_START) || (upd_kind == UPD_STOP));
      assign seq_commit = seq_hit && (upd_kind == UPD_COMMIT);
      assign stat_hit = stat_valid && (stat.channel == CHANNEL);

      // Stop on an event of the current session, unless a command renews it now
      assign evt_stop = evt_valid[ENGINE] && (evt[ENGINE].slot == SLOT)
                     && (evt[ENGINE].session == session_q) && running_q && !seq_resession;
      assign fail_stop = stat_hit && stat.failed && (stat.session == session_q) && running_q
                      && !seq_resession;
      assign stop = evt_stop || fail_stop;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          running_q <= 1'b0;
          busy_q <= 1'b0;
          committed_q <= 1'b0;
          session_q <= '0;
          gen_q <= '0;
          cause_q <= CAUSE_NONE;
          lock_q <= '0;
          notify_q <= 1'b0;
          kill_q <= 1'b0;
        end else begin
          // Apply the sequencer's change
          if (seq_hit) begin
            case (upd_kind)
              UPD_COMMIT: begin
                gen_q <= gen_q + 1'b1;
                committed_q <= 1'b1;
                busy_q <= running_q;
              end
              UPD_START: begin
                running_q <= 1'b1;
                session_q <= session_q + 1'b1;
              end
              UPD_STOP: begin
                running_q <= 1'b0;
                session_q <= session_q + 1'b1;
                busy_q <= 1'b0;
                cause_q <= CAUSE_HOST_STOP;
              end
              default: begin
                cause_q <= upd_cause;
              end
            endcase
          end

          // Release the commit once a dump of its generation is processed
          if (stat_hit && (stat.gen == gen_q) && !seq_commit) begin
            busy_q <= 1'b0;
          end

          // Go idle on an engine error or a failed recovery
          if (stop) begin
            running_q <= 1'b0;
            session_q <= session_q + 1'b1;
            busy_q <= 1'b0;
            cause_q <= evt_stop ? evt[ENGINE].cause : CAUSE_RECOVERY_FAILED;
          end

          if (stat_hit) begin
            lock_q <= '{
                cn0: stat.cn0,
                recovery: stat.recovery,
                side_peak: stat.side_peak,
                carrier_lock: stat.carrier_lock,
                code_lock: stat.code_lock
            };
          end

          // Queue the session notice and the engine stop
          if (seq_resession || stop) begin
            notify_q <= 1'b1;
          end else if (notify_any && (notify_pick == CHANNEL)) begin
            notify_q <= 1'b0;
          end
          // Drop a queued engine stop when a START or STOP replaces the session first,
          // because the stop carries the new session and would cancel it.
          if (fail_stop && !evt_stop) begin
            kill_q <= 1'b1;
          end else if (seq_resession || (kill_ack && (kill_channel == CHANNEL))) begin
            kill_q <= 1'b0;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (seq_commit) begin
          fixed_q <= upd_fixed;
        end
      end

      assign running[c] = running_q;
      assign busy[c] = busy_q;
      assign committed[c] = committed_q;
      assign session[c] = session_q;
      assign gen[c] = gen_q;
      assign cause[c] = cause_q;
      assign fixed[c] = fixed_q;
      assign lock[c] = lock_q;
      assign notify_vec[c] = notify_q;
      assign kill_vec[c] = kill_q;
      assign stop_vec[c] = stop;
    end else begin : g_absent
      assign running[c] = 1'b0;
      assign busy[c] = 1'b0;
      assign committed[c] = 1'b0;
      assign session[c] = '0;
      assign gen[c] = '0;
      assign cause[c] = CAUSE_NONE;
      assign fixed[c] = '0;
      assign lock[c] = '0;
      assign notify_vec[c] = 1'b0;
      assign kill_vec[c] = 1'b0;
      assign stop_vec[c] = 1'b0;
    end
  end

  // Sequencer view
  assign sel_running = running[sel_channel];
  assign sel_busy = busy[sel_channel];
  assign sel_committed = committed[sel_channel];
  assign sel_notify = notify_vec[sel_channel];
  assign sel_session = session[sel_channel];
  assign sel_gen = gen[sel_channel];
  assign sel_fixed = fixed[sel_channel];

  assign kill_valid = |kill_vec;
  assign kill_channel = lowest_channel(kill_vec);

  // Register view
  assign rd_status = {
    8'b0,
    session[rd_channel],
    4'b0,
    gen[rd_channel],
    cause[rd_channel],
    2'b0,
    busy[rd_channel],
    running[rd_channel]
  };
  assign rd_lock = {lock[rd_channel].cn0, 12'b0, lock[rd_channel][3:0]};
  assign rd_busy = busy[rd_channel];

  // Interrupt causes, the engine ones whatever the session
  assign chan_event_set = stop_vec;

  always_comb begin
    parity_set  = 1'b0;
    overrun_set = 1'b0;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      parity_set |= evt_valid[e] && (evt[e].cause == CAUSE_PARITY);
      overrun_set |= evt_valid[e] && (evt[e].cause == CAUSE_OVERRUN);
    end
  end

  // Send one session notice a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_valid <= 1'b0;
    end else begin
      sess_valid <= notify_any;
    end
  end

  always_ff @(posedge clk) begin
    if (notify_any) begin
      sess_channel <= notify_pick;
      sess_tag <= session[notify_pick];
      sess_running <= running[notify_pick];
      sess_gen <= gen[notify_pick];
    end
  end

endmodule
