// Host registers

module spt_reg
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8,
    parameter bit VEVL_ENABLE = 1,
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [AXI_ADDR_W-1:0] s_axil_awaddr,
    input  logic [AXI_DATA_W-1:0] s_axil_wdata,
    input  logic [AXI_STRB_W-1:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [AXI_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [AXI_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    spt_host_if.host      host [NUM_ENGINES],
    spt_lpcfg_if.reg_side lpcfg,
    spt_stat_if.reg_side  stat,
    spt_ctl_if.reg_side   ctl,

    output logic irq
);

  localparam int unsigned NUM_CHANNELS = NUM_ENGINES * CHANNELS_PER_ENGINE;
  localparam int unsigned RAM_WORD_W = AXI_DATA_W + 1;
  localparam int unsigned RAM_DEPTH = NUM_CHANNELS * CHAN_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned CHAN_ADDR_W = CHANNEL_W + CHAN_WORD_W;
  localparam int unsigned MON_CHAN_ADDR_W = CHANNEL_W + MON_WORD_W;
  localparam int unsigned MON_DEPTH = NUM_CHANNELS * MON_WORDS;
  localparam int unsigned MON_ADDR_W = $clog2(MON_DEPTH);
  localparam int unsigned CODE_LIMIT = SECONDARY_ENABLE ? CODE_WINDOW_WORDS : CODE_WORDS;
  localparam logic [AXI_STRB_W-1:0] FULL_STRB = '1;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_CHAN,
    REGION_MON,
    REGION_CODE
  } region_e;

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_DISPATCH,
    ACC_CHAN_DATA,
    ACC_COMMAND,
    ACC_CODE,
    ACC_CODE_WAIT,
    ACC_RESP
  } acc_state_e;

  // Front end request
  logic                               req_valid;
  logic                               req_write;
  logic        [      AXI_ADDR_W-1:0] req_addr;
  logic        [      AXI_DATA_W-1:0] req_wdata;
  logic        [      AXI_STRB_W-1:0] req_wstrb;
  logic                               req_done;
  axi_resp_e                          resp_q;
  logic        [      AXI_DATA_W-1:0] rdata_q;
  logic        [      AXI_DATA_W-1:0] write_mask;

  // Decoded access
  region_e                            region;
  logic        [       CHANNEL_W-1:0] channel;
  logic                               unused_byte_offset;
  acc_state_e                         state_q;
  region_e                            region_q;
  logic                               write_q;
  logic        [       CHANNEL_W-1:0] channel_q;
  logic        [     CHAN_WORD_W-1:0] word_q;
  logic        [     MON_INDEX_W-1:0] mon_index_q;
  logic                               mon_mapped;
  logic                               cfg_refused;
  logic        [     GLB_INDEX_W-1:0] glb_index_q;
  logic                               glb_valid;
  logic        [      AXI_DATA_W-1:0] glb_rdata;
  logic                               glb_error;
  logic                               parity_inject;
  logic        [     BLOCK_TAG_W-1:0] fill_block;
  logic        [CODE_WORD_ADDR_W-1:0] code_word_q;
  logic                               channel_absent_q;

  // Channel word RAM
  logic                               acc_ram_en;
  logic                               acc_ram_we;
  logic                               ram_en;
  logic                               ram_we;
  logic        [      RAM_ADDR_W-1:0] ram_addr;
  logic        [      RAM_WORD_W-1:0] ram_wdata;
  logic        [      RAM_WORD_W-1:0] ram_rdata;
  logic        [      AXI_DATA_W-1:0] chan_rdata;
  logic        [      AXI_DATA_W-1:0] chan_merged;

  // Monitor word RAM
  logic                               acc_mon_en;
  logic                               acc_mon_we;
  logic                               mon_en;
  logic                               mon_we;
  logic        [      MON_ADDR_W-1:0] mon_addr;
  logic        [      RAM_WORD_W-1:0] mon_rdata;

  // Command sequencer and channel state
  logic                               cmd_req;
  logic                               cmd_done;
  logic                               cmd_ram_en;
  logic        [     CHAN_ADDR_W-1:0] cmd_ram_addr;
  logic                               cmd_mon_en;
  logic        [ MON_CHAN_ADDR_W-1:0] cmd_mon_addr;
  logic        [       CHANNEL_W-1:0] sel_channel;
  logic                               sel_running;
  logic                               sel_busy;
  logic                               sel_committed;
  logic                               sel_notify;
  logic        [       SESSION_W-1:0] sel_session;
  logic        [           GEN_W-1:0] sel_gen;
  chan_fixed_t                        sel_fixed;
  logic                               upd_valid;
  chan_upd_e                          upd_kind;
  logic        [       CHANNEL_W-1:0] upd_channel;
  cause_e                             upd_cause;
  chan_fixed_t                        upd_fixed;
  logic                               kill_valid;
  logic        [       CHANNEL_W-1:0] kill_channel;
  logic                               kill_ack;
  logic                               hcmd_valid;
  logic        [        ENGINE_W-1:0] hcmd_engine;
  host_cmd_t                          hcmd;
  logic                               refuse_valid;
  logic        [       CHANNEL_W-1:0] refuse_channel;
  cause_e                             refuse_cause;
  logic        [      AXI_DATA_W-1:0] rd_status;
  logic        [      AXI_DATA_W-1:0] rd_lock;
  logic                               rd_busy;
  logic        [NUM_CHANNELS_MAX-1:0] chan_event_set;
  logic                               parity_set;
  logic                               overrun_set;

  // Engine ports
  logic                               code_req;
  logic        [        ENGINE_W-1:0] code_engine;
  logic                               code_grant         [MAX_ENGINES];
  logic                               code_rvalid        [MAX_ENGINES];
  logic        [                31:0] code_rdata         [MAX_ENGINES];
  logic                               code_rerr          [MAX_ENGINES];
  logic                               evt_valid          [MAX_ENGINES];
  eng_event_t                         evt                [MAX_ENGINES];

  spt_reg_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .req_wstrb     (req_wstrb),
      .req_done      (req_done),
      .req_resp      (resp_q),
      .req_rdata     (rdata_q)
  );

  // Apply byte strobes
  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      write_mask[8*b+:8] = {8{req_wstrb[b]}};
    end
  end

  // Byte lanes are chosen by the strobes alone
  assign unused_byte_offset = ^req_addr[1:0];

  // Find the region and channel of an address
  always_comb begin
    region  = REGION_NONE;
    channel = '0;
    if (req_addr[19:12] == '0) begin
      region = REGION_GLOBAL;
    end else if ((req_addr[19:14] == '0) && (req_addr[13:12] != 2'b11)) begin
      region  = REGION_CHAN;
      channel = {1'(req_addr[13:12] - 2'b01), req_addr[11:7]};
    end else if (req_addr[AXI_ADDR_W-1:MON_SPAN_W] == MON_BASE_INDEX) begin
      region  = REGION_MON;
      channel = req_addr[MON_SPAN_W-1:MON_STRIDE_W];
    end else if (req_addr[19:17] == 3'b010) begin
      region  = REGION_CODE;
      channel = req_addr[16:11];
    end
  end

  // Sequence the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ACC_IDLE;
    end else begin
      case (state_q)
        ACC_IDLE: begin
          if (req_valid) begin
            state_q <= ACC_DISPATCH;
          end
        end

        ACC_DISPATCH: begin
          state_q <= ACC_RESP;
          if (!channel_absent_q) begin
            if (region_q == REGION_CHAN) begin
              if (word_q == WORD_COMMAND) begin
                if (write_q && req_wstrb[0] && (req_wdata[1:0] != 2'b00)) begin
                  state_q <= ACC_COMMAND;
                end
              end else if ((word_q != WORD_LOCK_STATUS) && !cfg_refused) begin
                state_q <= ACC_CHAN_DATA;
              end
            end else if (region_q == REGION_MON) begin
              if (mon_mapped && !cfg_refused) begin
                state_q <= ACC_CHAN_DATA;
              end
            end else if (region_q == REGION_CODE) begin
              if ((code_word_q < CODE_WORD_ADDR_W'(CODE_LIMIT))
                  && !(write_q && (req_wstrb != FULL_STRB))) begin
                state_q <= ACC_CODE;
              end
            end
          end
        end

        ACC_CHAN_DATA: state_q <= ACC_RESP;

        ACC_COMMAND: begin
          if (cmd_done) begin
            state_q <= ACC_RESP;
          end
        end

        ACC_CODE: begin
          if (code_grant[code_engine]) begin
            state_q <= (write_q || code_rvalid[code_engine]) ? ACC_RESP : ACC_CODE_WAIT;
          end
        end

        ACC_CODE_WAIT: begin
          if (code_rvalid[code_engine]) begin
            state_q <= ACC_RESP;
          end
        end

        default: state_q <= ACC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ACC_IDLE) begin
      region_q <= region;
      write_q <= req_write;
      channel_q <= channel;
      channel_absent_q <= {1'b0, channel[CHANNEL_W-1:SLOT_W]} >= (ENGINE_W + 1)'(NUM_ENGINES);
      word_q <= req_addr[6:2];
      mon_index_q <= req_addr[MON_STRIDE_W-1:2];
      glb_index_q <= req_addr[11:2];
      code_word_q <= req_addr[10:2];
    end
  end

  assign req_done = state_q == ACC_RESP;

  // Refuse configuration writes while a commit is busy
  assign mon_mapped = mon_index_q < MON_INDEX_W'(MON_CFG_WORDS);
  assign cfg_refused = write_q && rd_busy
                    && (((region_q == REGION_CHAN) && (word_q <= WORD_LAST_CFG))
                        || (region_q == REGION_MON));

  // Answer the access
  always_ff @(posedge clk) begin
    case (state_q)
      ACC_DISPATCH: begin
        resp_q  <= RESP_OKAY;
        rdata_q <= '0;
        if (channel_absent_q || (region_q == REGION_NONE)) begin
          resp_q <= RESP_SLVERR;
        end else if (region_q == REGION_GLOBAL) begin
          resp_q  <= glb_error ? RESP_SLVERR : RESP_OKAY;
          rdata_q <= write_q ? '0 : glb_rdata;
        end else if (region_q == REGION_CHAN) begin
          if (word_q == WORD_COMMAND) begin
            rdata_q <= write_q ? '0 : rd_status;
          end else if (word_q == WORD_LOCK_STATUS) begin
            rdata_q <= write_q ? '0 : rd_lock;
          end else if (cfg_refused) begin
            resp_q <= RESP_SLVERR;
          end
        end else if (region_q == REGION_MON) begin
          if (!mon_mapped || cfg_refused) begin
            resp_q <= RESP_SLVERR;
          end
        end else if ((code_word_q >= CODE_WORD_ADDR_W'(CODE_LIMIT))
                     || (write_q && (req_wstrb != FULL_STRB))) begin
          resp_q <= RESP_SLVERR;
        end
      end
      ACC_CHAN_DATA: begin
        if (!write_q) begin
          rdata_q <= chan_rdata;
        end
      end
      ACC_CODE, ACC_CODE_WAIT: begin
        if (!write_q && code_rvalid[code_engine]) begin
          rdata_q <= code_rdata[code_engine];
          resp_q  <= code_rerr[code_engine] ? RESP_SLVERR : RESP_OKAY;
        end
      end
      default: ;
    endcase
  end

  // Global registers
  assign glb_valid = (state_q == ACC_DISPATCH) && (region_q == REGION_GLOBAL);

  spt_reg_glb #(
      .NUM_ENGINES     (NUM_ENGINES),
      .VEVL_ENABLE     (VEVL_ENABLE),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_glb (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_valid     (glb_valid),
      .acc_write     (write_q),
      .acc_index     (glb_index_q),
      .acc_wdata     (req_wdata),
      .acc_wstrb     (req_wstrb),
      .acc_rdata     (glb_rdata),
      .acc_error     (glb_error),
      .ctl           (ctl),
      .parity_inject (parity_inject),
      .fill_block    (fill_block),
      .parity_set    (parity_set),
      .overrun_set   (overrun_set),
      .refuse_valid  (refuse_valid),
      .refuse_channel(refuse_channel),
      .refuse_cause  (refuse_cause),
      .chan_event_set(chan_event_set),
      .irq           (irq)
  );

  // Channel and monitor words, read then merged on a write
  assign acc_ram_en = (region_q == REGION_CHAN)
                   && (((state_q == ACC_DISPATCH) && !channel_absent_q
                        && (word_q != WORD_COMMAND) && (word_q != WORD_LOCK_STATUS))
                       || ((state_q == ACC_CHAN_DATA) && write_q));
  assign acc_ram_we = (region_q == REGION_CHAN) && (state_q == ACC_CHAN_DATA);
  assign acc_mon_en = (region_q == REGION_MON)
                   && (((state_q == ACC_DISPATCH) && !channel_absent_q && mon_mapped)
                       || ((state_q == ACC_CHAN_DATA) && write_q));
  assign acc_mon_we = (region_q == REGION_MON) && (state_q == ACC_CHAN_DATA);
  assign chan_rdata = (region_q == REGION_MON) ? mon_rdata[AXI_DATA_W-1:0]
                                               : ram_rdata[AXI_DATA_W-1:0];
  assign chan_merged = (chan_rdata & ~write_mask) | (req_wdata & write_mask);

  assign ram_en = acc_ram_en || cmd_ram_en;
  assign ram_we = acc_ram_we && !cmd_ram_en;
  assign ram_addr = RAM_ADDR_W'(cmd_ram_en ? cmd_ram_addr : {channel_q, word_q});
  assign ram_wdata = {(^chan_merged) ^ parity_inject, chan_merged};

  spt_ram_sp #(
      .WIDTH(RAM_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_chan_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Keep the monitor words in a RAM of their own, with the same parity
  assign mon_en = acc_mon_en || cmd_mon_en;
  assign mon_we = acc_mon_we && !cmd_mon_en;
  assign mon_addr = MON_ADDR_W'(cmd_mon_en ? cmd_mon_addr : {channel_q, mon_index_q[MON_WORD_W-1:0]});

  spt_ram_sp #(
      .WIDTH(RAM_WORD_W),
      .DEPTH(MON_DEPTH)
  ) u_mon_ram (
      .clk  (clk),
      .en   (mon_en),
      .we   (mon_we),
      .addr (mon_addr),
      .wdata(ram_wdata),
      .rdata(mon_rdata)
  );

  // Commands
  assign cmd_req = state_q == ACC_COMMAND;

  spt_reg_cmd #(
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_req       (cmd_req),
      .cmd_op        (cmd_op_e'(req_wdata[1:0])),
      .cmd_channel   (channel_q),
      .cmd_done      (cmd_done),
      .ram_en        (cmd_ram_en),
      .ram_addr      (cmd_ram_addr),
      .ram_rdata     (ram_rdata),
      .mon_en        (cmd_mon_en),
      .mon_addr      (cmd_mon_addr),
      .mon_rdata     (mon_rdata),
      .sel_channel   (sel_channel),
      .sel_running   (sel_running),
      .sel_busy      (sel_busy),
      .sel_committed (sel_committed),
      .sel_notify    (sel_notify),
      .sel_session   (sel_session),
      .sel_gen       (sel_gen),
      .sel_fixed     (sel_fixed),
      .upd_valid     (upd_valid),
      .upd_kind      (upd_kind),
      .upd_channel   (upd_channel),
      .upd_cause     (upd_cause),
      .upd_fixed     (upd_fixed),
      .kill_valid    (kill_valid),
      .kill_channel  (kill_channel),
      .kill_ack      (kill_ack),
      .fill_block    (fill_block),
      .hcmd_valid    (hcmd_valid),
      .hcmd_engine   (hcmd_engine),
      .hcmd          (hcmd),
      .cfg_valid     (lpcfg.cfg_valid),
      .cfg_channel   (lpcfg.cfg_channel),
      .cfg_bank      (lpcfg.cfg_bank),
      .cfg_word      (lpcfg.cfg_word),
      .cfg_data      (lpcfg.cfg_data),
      .refuse_valid  (refuse_valid),
      .refuse_channel(refuse_channel),
      .refuse_cause  (refuse_cause)
  );

  spt_reg_chan #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_chan (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_valid     (evt_valid),
      .evt           (evt),
      .stat_valid    (stat.valid),
      .stat          (stat.status),
      .upd_valid     (upd_valid),
      .upd_kind      (upd_kind),
      .upd_channel   (upd_channel),
      .upd_cause     (upd_cause),
      .upd_fixed     (upd_fixed),
      .sel_channel   (sel_channel),
      .sel_running   (sel_running),
      .sel_busy      (sel_busy),
      .sel_committed (sel_committed),
      .sel_notify    (sel_notify),
      .sel_session   (sel_session),
      .sel_gen       (sel_gen),
      .sel_fixed     (sel_fixed),
      .kill_valid    (kill_valid),
      .kill_channel  (kill_channel),
      .kill_ack      (kill_ack),
      .rd_channel    (channel_q),
      .rd_status     (rd_status),
      .rd_lock       (rd_lock),
      .rd_busy       (rd_busy),
      .chan_event_set(chan_event_set),
      .parity_set    (parity_set),
      .overrun_set   (overrun_set),
      .sess_valid    (lpcfg.sess_valid),
      .sess_channel  (lpcfg.sess_channel),
      .sess_tag      (lpcfg.sess_tag),
      .sess_running  (lpcfg.sess_running),
      .sess_gen      (lpcfg.sess_gen)
  );

  // Engine ports
  assign code_req = state_q == ACC_CODE;
  assign code_engine = channel_q[CHANNEL_W-1:SLOT_W];

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_host
    if (e < NUM_ENGINES) begin : g_used
      assign host[e].code_req = code_req && (code_engine == ENGINE_W'(e));
      assign host[e].code_write = write_q;
      assign host[e].code_addr = {channel_q[SLOT_W-1:0], code_word_q};
      assign host[e].code_wdata = req_wdata;
      assign host[e].code_inject = parity_inject;
      assign host[e].cmd_valid = hcmd_valid && (hcmd_engine == ENGINE_W'(e));
      assign host[e].cmd = hcmd;
      assign code_grant[e] = host[e].code_grant;
      assign code_rvalid[e] = host[e].code_rvalid;
      assign code_rdata[e] = host[e].code_rdata;
      assign code_rerr[e] = host[e].code_rerr;
      assign evt_valid[e] = host[e].evt_valid;
      assign evt[e] = host[e].evt;
    end else begin : g_absent
      assign code_grant[e] = 1'b0;
      assign code_rvalid[e] = 1'b0;
      assign code_rdata[e] = '0;
      assign code_rerr[e] = 1'b0;
      assign evt_valid[e] = 1'b0;
      assign evt[e] = '0;
    end
  end

endmodule
