// Test-plan cover points

// In Verilator 5.052 every instance of a covergroup samples the signals of the
// first instance when the group samples on a clock, so each group here is
// sampled by an explicit sample() call with its values as arguments.

// Host commands that reached an engine, counted across the engines
package spt_cov_pkg;
  int unsigned config_cmds = 0;
  int unsigned start_cmds = 0;
endpackage

// Host commands leaving the registers, one instance an engine
module spt_cov_host
  import spt_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      cmd_valid,
    input cmd_kind_e cmd_kind
);

  // Count the commands an engine receives
  always @(posedge clk) begin
    if (rst_n && cmd_valid && (cmd_kind == CMD_CONFIG)) spt_cov_pkg::config_cmds++;
    if (rst_n && cmd_valid && (cmd_kind == CMD_START)) spt_cov_pkg::start_cmds++;
  end

endmodule

// Top-level ports: commands and their refusals, the record stream, the build
module spt_cov_top
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES      = 8,
    parameter bit          VEVL_ENABLE      = 1'b1,
    parameter bit          SECONDARY_ENABLE = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [19:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [19:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast
);

  localparam logic [19:0] CHAN_BASE = 20'h01000;
  localparam logic [19:0] CHAN_END = 20'h03000;
  localparam logic [19:0] REFUSAL_ADDR = 20'h00044;
  localparam logic [6:0] COMMAND_OFFSET = 7'h7C;
  localparam logic [6:0] LAST_CFG_OFFSET = 7'h58;
  localparam int unsigned FLAGS_BEAT = 4;

  typedef enum logic [2:0] {
    OUT_COMMIT_ACCEPTED,
    OUT_COMMIT_REFUSED,
    OUT_START_ACCEPTED,
    OUT_START_REFUSED,
    OUT_STOP,
    OUT_CFG_WRITE_BUSY
  } outcome_e;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_COMMIT,
    KIND_START,
    KIND_STOP
  } command_e;

  logic        [19:0] waddr_q;
  logic        [31:0] wdata_q;
  logic        [ 3:0] wstrb_q;
  logic        [19:0] raddr_q;
  logic               b_done_q;
  command_e           b_command_q;
  logic        [ 5:0] b_channel_q;
  logic               b_cfg_busy_q;
  int unsigned        config_base_q;
  int unsigned        start_base_q;
  command_e           refused_kind_q;
  logic        [ 5:0] refused_channel_q;
  logic        [ 2:0] beat_q;

  logic               in_channel;
  logic        [ 5:0] channel;
  logic        [ 6:0] offset;
  command_e           command;

  assign in_channel = (waddr_q >= CHAN_BASE) && (waddr_q < CHAN_END);
  assign channel    = 6'((waddr_q - CHAN_BASE) >> 7);
  assign offset     = waddr_q[6:0];
  assign command    = !(in_channel && (offset == COMMAND_OFFSET) && wstrb_q[0]) ? KIND_NONE :
                      (wdata_q[1:0] == 2'd1) ? KIND_COMMIT :
                      (wdata_q[1:0] == 2'd2) ? KIND_START :
                      (wdata_q[1:0] == 2'd3) ? KIND_STOP : KIND_NONE;

  covergroup cg_command with function sample (outcome_e outcome);
    option.per_instance = 0;
    cp_outcome : coverpoint outcome {
      bins commit_accepted = {OUT_COMMIT_ACCEPTED};
      bins commit_refused = {OUT_COMMIT_REFUSED};
      bins start_accepted = {OUT_START_ACCEPTED};
      bins start_refused = {OUT_START_REFUSED};
      bins stop = {OUT_STOP};
      bins cfg_write_busy = {OUT_CFG_WRITE_BUSY};
    }
  endgroup

  // Refusal codes: the command kind above the cause
  localparam logic [5:0] COMMIT_CONFIG = {2'(KIND_COMMIT), 4'(CAUSE_CONFIG)};
  localparam logic [5:0] COMMIT_BUSY = {2'(KIND_COMMIT), 4'(CAUSE_BUSY)};
  localparam logic [5:0] COMMIT_PARITY = {2'(KIND_COMMIT), 4'(CAUSE_PARITY)};
  localparam logic [5:0] START_CONFIG = {2'(KIND_START), 4'(CAUSE_CONFIG)};
  localparam logic [5:0] START_LATE = {2'(KIND_START), 4'(CAUSE_START_LATE)};
  localparam logic [5:0] START_PARITY = {2'(KIND_START), 4'(CAUSE_PARITY)};

  covergroup cg_refusal with function sample (logic [5:0] code);
    option.per_instance = 0;
    cp_refusal : coverpoint code {
      bins commit_config = {COMMIT_CONFIG};
      bins commit_busy = {COMMIT_BUSY};
      bins commit_parity = {COMMIT_PARITY};
      bins start_config = {START_CONFIG};
      bins start_late = {START_LATE};
      bins start_parity = {START_PARITY};
    }
  endgroup

  covergroup cg_stream with function sample (logic stall, logic beat);
    option.per_instance = 0;
    cp_stall : coverpoint stall {bins backpressure = {1'b1};}
    cp_beat : coverpoint beat {bins taken = {1'b1};}
  endgroup

  covergroup cg_record with function sample (logic [15:0] flags);
    option.per_instance = 0;
    cp_code_lock : coverpoint flags[FLAG_CODE_LOCK] {bins set = {1'b1};}
    cp_carrier_lock : coverpoint flags[FLAG_CARRIER_LOCK] {bins set = {1'b1};}
    cp_side_peak : coverpoint flags[FLAG_SIDE_PEAK] {bins set = {1'b1};}
    cp_cycle_slip : coverpoint flags[FLAG_CYCLE_SLIP] {bins set = {1'b1};}
    cp_saturation : coverpoint flags[FLAG_SATURATION] {bins set = {1'b1};}
    cp_recovery : coverpoint flags[FLAG_RECOVERY] {bins set = {1'b1};}
    cp_pilot : coverpoint flags[FLAG_PILOT] {bins set = {1'b1};}
    cp_record_loss : coverpoint flags[FLAG_RECORD_LOSS] {bins set = {1'b1};}
  endgroup

  covergroup cg_build with function sample (logic [1:0] options);
    option.per_instance = 0;
    cp_build : coverpoint options {
      bins full = {2'b11};
      bins reduced = {2'b00};
    }
  endgroup

  cg_command cg_command_inst = new();
  cg_refusal cg_refusal_inst = new();
  cg_stream  cg_stream_inst = new();
  cg_record  cg_record_inst = new();
  cg_build   cg_build_inst = new();

  // Capture each write and read request
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) waddr_q <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      wdata_q <= s_axil_wdata;
      wstrb_q <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) raddr_q <= s_axil_araddr;
  end

  // Judge a command a cycle after its response. Only one write is open at a
  // time, and only commands make the registers send commands to the engines,
  // so the engine commands counted since the last response belong to this write.
  always @(posedge clk) begin
    if (!rst_n) begin
      b_done_q       <= 1'b0;
      refused_kind_q <= KIND_NONE;
      config_base_q  <= spt_cov_pkg::config_cmds;
      start_base_q   <= spt_cov_pkg::start_cmds;
    end else begin
      b_done_q     <= s_axil_bvalid && s_axil_bready;
      b_command_q  <= command;
      b_channel_q  <= channel;
      b_cfg_busy_q <= in_channel && (offset <= LAST_CFG_OFFSET) && (s_axil_bresp == 2'b10);
      if (b_done_q) begin
        config_base_q <= spt_cov_pkg::config_cmds;
        start_base_q  <= spt_cov_pkg::start_cmds;
        if (b_command_q != KIND_NONE) refused_kind_q <= KIND_NONE;
        case (b_command_q)
          KIND_COMMIT: begin
            if (spt_cov_pkg::config_cmds != config_base_q) begin
              cg_command_inst.sample(OUT_COMMIT_ACCEPTED);
            end else begin
              cg_command_inst.sample(OUT_COMMIT_REFUSED);
              refused_kind_q    <= KIND_COMMIT;
              refused_channel_q <= b_channel_q;
            end
          end
          KIND_START: begin
            if (spt_cov_pkg::start_cmds != start_base_q) begin
              cg_command_inst.sample(OUT_START_ACCEPTED);
            end else begin
              cg_command_inst.sample(OUT_START_REFUSED);
              refused_kind_q    <= KIND_START;
              refused_channel_q <= b_channel_q;
            end
          end
          KIND_STOP: cg_command_inst.sample(OUT_STOP);
          default: begin
            if (b_cfg_busy_q) cg_command_inst.sample(OUT_CFG_WRITE_BUSY);
          end
        endcase
      end

      // Take the cause of a refusal from the first read of REFUSAL after it
      if (s_axil_rvalid && s_axil_rready && (raddr_q == REFUSAL_ADDR) && (refused_kind_q != KIND_NONE)
          && (s_axil_rdata[5:0] == refused_channel_q)) begin
        cg_refusal_inst.sample({2'(refused_kind_q), s_axil_rdata[11:8]});
        refused_kind_q <= KIND_NONE;
      end
    end
  end

  // Follow the record beats
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      if (m_axis_tvalid) cg_stream_inst.sample(!m_axis_tready, m_axis_tready);
      if (m_axis_tvalid && m_axis_tready) begin
        beat_q <= m_axis_tlast ? '0 : beat_q + 1'b1;
        if (beat_q == 3'(FLAGS_BEAT)) cg_record_inst.sample(m_axis_tdata[63:48]);
        if (m_axis_tlast) cg_build_inst.sample({VEVL_ENABLE, SECONDARY_ENABLE});
      end
    end
  end

endmodule

// Engine: modulation and integration length, epoch edges, slots, stops
module spt_cov_engine
  import spt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   load,
    input logic [  CHANNEL_W-1:0] channel,
    input logic [BLOCK_TAG_W-1:0] block_tag,
    input logic                   boc,
    input logic [            3:0] boc_m,
    input logic                   code_rd_valid,
    input logic                   code_rd_err,
    input logic                   evt_valid,
    input logic [     SLOT_W-1:0] evt_slot,
    input cause_e                 evt_cause,
    input logic                   code_rvalid,
    input logic                   code_rerr,
    input logic                   dump_valid,
    input logic                   dump_ready,
    input dump_rec_t              dump_rec
);

  localparam int unsigned SLOTS = CHANNELS_PER_ENGINE;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);

  // Integration bins in samples at 38.4 Msps, 1 ms and 20 ms within 1%
  localparam int unsigned MS1_LOW = 38016;
  localparam int unsigned MS1_HIGH = 38784;
  localparam int unsigned MS20_LOW = 760320;
  localparam int unsigned MS20_HIGH = 775680;

  typedef enum logic [2:0] {
    STOP_OVERRUN,
    STOP_PARITY_STATE,
    STOP_PARITY_CODE,
    HOST_READ_PARITY
  } stop_e;

  logic [       SLOTS-1:0] loaded_q;
  logic [ BLOCK_TAG_W-1:0] tag_q;
  logic [      SLOT_W-1:0] slot_q;
  logic [       SLOTS-1:0] code_err_q;
  logic [             3:0] mod_q        [SLOTS];
  logic [       SLOTS-1:0] dumped_q;
  logic [   SESSION_W-1:0] session_q    [SLOTS];
  logic                    last_dump_q;
  logic [   CHANNEL_W-1:0] last_channel_q;
  logic [SAMPLE_TAG_W-1:0] last_sample_q;
  logic [      SLOT_W-1:0] dump_slot;

  assign dump_slot = dump_rec.channel[SLOT_W-1:0];

  covergroup cg_engine_slots with function sample (int unsigned loaded);
    option.per_instance = 0;
    cp_loaded : coverpoint loaded {
      bins one = {1};
      bins some = {[2 : SLOTS - 1]};
      bins all = {SLOTS};
    }
  endgroup

  covergroup cg_engine_stop with function sample (stop_e kind);
    option.per_instance = 0;
    cp_stop : coverpoint kind {
      bins overrun = {STOP_OVERRUN};
      bins parity_state_ram = {STOP_PARITY_STATE};
      bins parity_code_ram = {STOP_PARITY_CODE};
      bins host_read_parity = {HOST_READ_PARITY};
    }
  endgroup

  // Modulation 0 is BPSK-R, otherwise M of sine-BOC
  covergroup cg_engine_dump with function sample (logic [3:0] modulation, int unsigned nsamp);
    option.per_instance = 0;
    cp_modulation : coverpoint modulation {
      bins bpsk = {0};
      bins boc_m2 = {2};
      bins boc_m4 = {4};
      bins boc_m6 = {6};
      bins boc_m8 = {8};
      bins boc_m10 = {10};
      bins boc_m12 = {12};
    }
    cp_integration : coverpoint nsamp {
      bins below_1ms = {[1 : MS1_LOW - 1]};
      bins ms1 = {[MS1_LOW : MS1_HIGH]};
      bins between = {[MS1_HIGH + 1 : MS20_LOW - 1]};
      bins ms20 = {[MS20_LOW : MS20_HIGH]};
      bins above_20ms = {[MS20_HIGH + 1 : $]};
    }
    x_modulation_integration : cross cp_modulation, cp_integration;
  endgroup

  covergroup cg_dump_epoch with function sample (logic [OFFSET_W-1:0] offset);
    option.per_instance = 0;
    cp_offset : coverpoint offset {
      bins first_sample = {0};
      bins last_sample = {LAST_OFFSET};
      bins middle = {[1 : LAST_OFFSET - 1]};
    }
  endgroup

  covergroup cg_marker_sample with function sample (logic [OFFSET_W-1:0] offset);
    option.per_instance = 0;
    cp_offset : coverpoint offset {
      bins first_sample = {0};
      bins last_sample = {LAST_OFFSET};
    }
  endgroup

  covergroup cg_dump_event with function sample (logic [1:0] event_kind);
    option.per_instance = 0;
    cp_event : coverpoint event_kind {
      bins dump_and_marker_same_sample = {2'd1};
      bins saturated_dump = {2'd2};
    }
  endgroup

  cg_engine_slots cg_slots_inst = new();
  cg_engine_stop  cg_stop_inst = new();
  cg_engine_dump   cg_dump_inst = new();
  cg_dump_epoch    cg_epoch_inst = new();
  cg_marker_sample cg_marker_inst = new();
  cg_dump_event    cg_event_inst = new();

  // Count the slots loaded for each block, and keep each slot's modulation
  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_q   <= '0;
      tag_q      <= '0;
      code_err_q <= '0;
    end else begin
      if (load) begin
        if ((block_tag != tag_q) && (loaded_q != '0)) cg_slots_inst.sample($countones(loaded_q));
        tag_q                          <= block_tag;
        loaded_q                       <= ((block_tag == tag_q) ? loaded_q : '0)
                                          | (SLOTS'(1) << channel[SLOT_W-1:0]);
        slot_q                         <= channel[SLOT_W-1:0];
        code_err_q[channel[SLOT_W-1:0]] <= 1'b0;
        mod_q[channel[SLOT_W-1:0]]      <= boc ? boc_m : 4'd0;
      end else if (code_rd_valid && code_rd_err) begin
        code_err_q[slot_q] <= 1'b1;
      end

      // Tell a parity stop from the code RAM by a code read error in its slot
      if (evt_valid && (evt_cause == CAUSE_OVERRUN)) cg_stop_inst.sample(STOP_OVERRUN);
      if (evt_valid && (evt_cause == CAUSE_PARITY)) begin
        cg_stop_inst.sample(code_err_q[evt_slot] ? STOP_PARITY_CODE : STOP_PARITY_STATE);
      end
      if (code_rvalid && code_rerr) cg_stop_inst.sample(HOST_READ_PARITY);
    end
  end

  // Sample dumps and markers as they leave the engine
  always @(posedge clk) begin
    if (!rst_n) begin
      dumped_q    <= '0;
      last_dump_q <= 1'b0;
    end else if (dump_valid && dump_ready) begin
      if (dump_rec.kind == REC_DUMP) begin
        cg_epoch_inst.sample(dump_rec.sample[OFFSET_W-1:0]);
        if (dump_rec.sat != '0) cg_event_inst.sample(2'd2);

        // The first dump of a session holds a partial integration
        if (dumped_q[dump_slot] && (session_q[dump_slot] == dump_rec.session)) begin
          cg_dump_inst.sample(mod_q[dump_slot], 32'(dump_rec.nsamp));
        end
        dumped_q[dump_slot]  <= 1'b1;
        session_q[dump_slot] <= dump_rec.session;
      end else begin
        cg_marker_inst.sample(dump_rec.sample[OFFSET_W-1:0]);
        if (last_dump_q && (last_channel_q == dump_rec.channel) && (last_sample_q == dump_rec.sample)) begin
          cg_event_inst.sample(2'd1);
        end
      end
      last_dump_q    <= dump_rec.kind == REC_DUMP;
      last_channel_q <= dump_rec.channel;
      last_sample_q  <= dump_rec.sample;
    end
  end

endmodule

// Loop processor status: how recoveries end
module spt_cov_stat
  import spt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input lp_status_t status
);

  localparam int unsigned NUM_CHANNELS = 1 << CHANNEL_W;

  typedef enum logic [1:0] {
    END_RESUME,
    END_IDLE_FAILED_SWEEPS,
    END_IDLE_NO_HELD_LOCK
  } end_e;

  logic [NUM_CHANNELS-1:0] recovery_q;
  logic [   SESSION_W-1:0] session_q  [NUM_CHANNELS];

  covergroup cg_recovery with function sample (end_e outcome);
    option.per_instance = 0;
    cp_end : coverpoint outcome {
      bins resume = {END_RESUME};
      bins idle_failed_sweeps = {END_IDLE_FAILED_SWEEPS};
      bins idle_no_held_lock = {END_IDLE_NO_HELD_LOCK};
    }
  endgroup

  cg_recovery cg_recovery_inst = new();

  // A recovery resumes when a status of the same session clears its flag
  always @(posedge clk) begin
    if (!rst_n) begin
      recovery_q <= '0;
    end else if (valid) begin
      if (status.failed) begin
        cg_recovery_inst.sample(status.recovery ? END_IDLE_FAILED_SWEEPS : END_IDLE_NO_HELD_LOCK);
      end else if (recovery_q[status.channel] && !status.recovery
                   && (session_q[status.channel] == status.session)) begin
        cg_recovery_inst.sample(END_RESUME);
      end
      recovery_q[status.channel] <= status.recovery && !status.failed;
      session_q[status.channel]  <= status.session;
    end
  end

endmodule

// Lock monitor answers: kappa stages, sweeps that start again, recoveries without a held lock
module spt_cov_mon
  import spt_pkg::*;
#(
    parameter int unsigned TAG_W  = 2,
    parameter int unsigned STEP_W = 34
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     req_valid,
    input logic                     req_marker,
    input logic [        TAG_W-1:0] req_tag,
    input logic [    CHANNEL_W-1:0] req_channel,
    input logic                     req_first,
    input logic                     req_boc,
    input logic [              7:0] req_kappa_pull,
    input logic [              7:0] req_kappa_track,
    input logic [              7:0] req_rec_count,
    input logic [              7:0] req_lock_hold,
    input logic                     rsp_valid,
    input logic [        TAG_W-1:0] rsp_tag,
    input logic                     rsp_code_lock,
    input logic                     rsp_recovery,
    input logic                     rsp_failed,
    input logic signed [STEP_W-1:0] rsp_step,
    input logic [              7:0] rsp_kappa
);

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned NUM_CHANNELS = 1 << CHANNEL_W;

  typedef enum logic [1:0] {
    KAPPA_PULL,
    KAPPA_RAMP,
    KAPPA_TRACK
  } stage_e;

  typedef enum logic [1:0] {
    SWEEP_RESTART,
    RECOVERY_AGAIN_NO_HELD_LOCK
  } sweep_e;

  // request fields by tag
  logic                     boc_dump_q [TAGS];
  logic [    CHANNEL_W-1:0] channel_q  [TAGS];
  logic                     first_q    [TAGS];
  logic [              7:0] pull_q     [TAGS];
  logic [              7:0] track_q    [TAGS];
  logic [              7:0] count_q    [TAGS];
  logic [              7:0] hold_q     [TAGS];

  // recovery state by channel
  logic [NUM_CHANNELS-1:0]  recovery_q;
  logic [NUM_CHANNELS-1:0]  resumed_q;
  logic [NUM_CHANNELS-1:0]  restart_seen_q;
  int unsigned              forward_q  [NUM_CHANNELS];
  int unsigned              lock_run_q [NUM_CHANNELS];
  int unsigned              lock_best_q[NUM_CHANNELS];

  logic [    CHANNEL_W-1:0] ch;
  int unsigned              run;

  covergroup cg_kappa with function sample (stage_e stage);
    option.per_instance = 0;
    cp_stage : coverpoint stage {
      bins pull_in = {KAPPA_PULL};
      bins ramping = {KAPPA_RAMP};
      bins tracking = {KAPPA_TRACK};
    }
  endgroup

  covergroup cg_sweep with function sample (sweep_e event_kind);
    option.per_instance = 0;
    cp_sweep : coverpoint event_kind {
      bins failed_sweep_restarts = {SWEEP_RESTART};
      bins recovery_again_without_held_lock = {RECOVERY_AGAIN_NO_HELD_LOCK};
    }
  endgroup

  cg_kappa cg_kappa_inst = new();
  cg_sweep cg_sweep_inst = new();

  // Keep the request of every tag
  always_ff @(posedge clk) begin
    if (req_valid) begin
      boc_dump_q[req_tag] <= req_boc && !req_marker;
      channel_q[req_tag]  <= req_channel;
      first_q[req_tag]    <= req_first;
      pull_q[req_tag]     <= req_kappa_pull;
      track_q[req_tag]    <= req_kappa_track;
      count_q[req_tag]    <= req_rec_count;
      hold_q[req_tag]     <= req_lock_hold;
    end
  end

  // Classify each answer to a sine-BOC dump
  always @(posedge clk) begin
    if (!rst_n) begin
      recovery_q     <= '0;
      resumed_q      <= '0;
      restart_seen_q <= '0;
    end else if (rsp_valid && boc_dump_q[rsp_tag]) begin
      ch = channel_q[rsp_tag];
      if (rsp_kappa == pull_q[rsp_tag]) cg_kappa_inst.sample(KAPPA_PULL);
      else if (rsp_kappa == track_q[rsp_tag]) cg_kappa_inst.sample(KAPPA_TRACK);
      else cg_kappa_inst.sample(KAPPA_RAMP);

      // A session starts with no recovery history
      if (first_q[rsp_tag]) begin
        resumed_q[ch]   <= 1'b0;
        lock_best_q[ch] <= 0;
        lock_run_q[ch]  <= 0;
      end

      // Forward steps past the offsets of one sweep mean a failed sweep started again
      if (rsp_recovery && !rsp_failed) begin
        if (!recovery_q[ch]) begin
          forward_q[ch]      <= (rsp_step > 0) ? 1 : 0;
          restart_seen_q[ch] <= 1'b0;
          if (resumed_q[ch] && !first_q[rsp_tag] && (lock_best_q[ch] < 32'(hold_q[rsp_tag]))) begin
            cg_sweep_inst.sample(RECOVERY_AGAIN_NO_HELD_LOCK);
          end
        end else if (rsp_step > 0) begin
          forward_q[ch] <= forward_q[ch] + 1;
          if ((forward_q[ch] + 1 > 32'(count_q[rsp_tag]) - 1) && !restart_seen_q[ch]) begin
            cg_sweep_inst.sample(SWEEP_RESTART);
            restart_seen_q[ch] <= 1'b1;
          end
        end
      end

      // Longest run of reported code lock since the last recovery ended
      if (recovery_q[ch] && !rsp_recovery) begin
        resumed_q[ch]   <= !rsp_failed;
        lock_best_q[ch] <= 0;
        lock_run_q[ch]  <= 0;
      end else if (!rsp_recovery) begin
        run = rsp_code_lock ? lock_run_q[ch] + 1 : 0;
        lock_run_q[ch] <= run;
        if (run > lock_best_q[ch]) lock_best_q[ch] <= run;
      end
      recovery_q[ch] <= rsp_recovery && !rsp_failed;
    end
  end

endmodule

bind spt_host_if spt_cov_host u_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .cmd_valid(cmd_valid),
    .cmd_kind(cmd.kind)
);

bind spt_top spt_cov_top #(
    .NUM_ENGINES     (NUM_ENGINES),
    .VEVL_ENABLE     (VEVL_ENABLE),
    .SECONDARY_ENABLE(SECONDARY_ENABLE)
) u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast)
);

bind spt_engine spt_cov_engine u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (slot_bus.load),
    .channel      (slot_bus.channel),
    .block_tag    (slot_bus.block_tag),
    .boc          (slot_bus.ctx.cfg.boc),
    .boc_m        (slot_bus.ctx.cfg.boc_m),
    .code_rd_valid(slot_bus.code_rd_valid),
    .code_rd_err  (slot_bus.code_rd_err),
    .evt_valid    (host.evt_valid),
    .evt_slot     (host.evt.slot),
    .evt_cause    (host.evt.cause),
    .code_rvalid  (host.code_rvalid),
    .code_rerr    (host.code_rerr),
    .dump_valid   (dump.valid),
    .dump_ready   (dump.ready),
    .dump_rec     (dump.rec)
);

bind spt_stat_if spt_cov_stat u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (valid),
    .status(status)
);

bind spt_mon_if spt_cov_mon #(
    .TAG_W (TAG_W),
    .STEP_W($bits(rsp_step))
) u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req_marker     (req_marker),
    .req_tag        (req_tag),
    .req_channel    (req_channel),
    .req_first      (req_first),
    .req_boc        (req_boc),
    .req_kappa_pull (req_boc_cfg.kappa_pull),
    .req_kappa_track(req_boc_cfg.kappa_track),
    .req_rec_count  (req_boc_cfg.rec_count),
    .req_lock_hold  (req_boc_cfg.lock_hold),
    .rsp_valid      (rsp_valid),
    .rsp_tag        (rsp_tag),
    .rsp_code_lock  (rsp_code_lock),
    .rsp_recovery   (rsp_recovery),
    .rsp_failed     (rsp_failed),
    .rsp_step       (rsp_step),
    .rsp_kappa      (rsp_kappa)
);
