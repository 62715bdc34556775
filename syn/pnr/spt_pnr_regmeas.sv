// Register and measurement layout block

module spt_pnr_regmeas
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter int unsigned NUM_ENGINES      = 8,
    parameter bit          VEVL_ENABLE      = 1,
    parameter bit          SECONDARY_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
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

    // host access to the engines
    output logic       [NUM_ENGINES-1:0]                  code_req,
    output logic       [NUM_ENGINES-1:0]                  code_write,
    output logic       [NUM_ENGINES-1:0][CODE_ADDR_W-1:0] code_addr,
    output logic       [NUM_ENGINES-1:0][           31:0] code_wdata,
    output logic       [NUM_ENGINES-1:0]                  code_inject,
    input  logic       [NUM_ENGINES-1:0]                  code_grant,
    input  logic       [NUM_ENGINES-1:0]                  code_rvalid,
    input  logic       [NUM_ENGINES-1:0][           31:0] code_rdata,
    input  logic       [NUM_ENGINES-1:0]                  code_rerr,
    output logic       [NUM_ENGINES-1:0]                  cmd_valid,
    output host_cmd_t  [NUM_ENGINES-1:0]                  cmd,
    input  logic       [NUM_ENGINES-1:0]                  evt_valid,
    input  eng_event_t [NUM_ENGINES-1:0]                  evt,

    // loop processor configuration and sessions
    output logic                  cfg_valid,
    output logic [ CHANNEL_W-1:0] cfg_channel,
    output logic                  cfg_bank,
    output logic [CFG_WORD_W-1:0] cfg_word,
    output logic [          31:0] cfg_data,
    output logic                  sess_valid,
    output logic [ CHANNEL_W-1:0] sess_channel,
    output logic [ SESSION_W-1:0] sess_tag,
    output logic                  sess_running,
    output logic [     GEN_W-1:0] sess_gen,

    // loop processor status
    input logic       stat_valid,
    input lp_status_t status,

    // intake control
    output logic                      intake_en,
    output logic                      count_wr_lo,
    output logic                      count_wr_hi,
    output logic [              31:0] count_wdata,
    input  logic [SAMPLE_COUNT_W-1:0] sample_count,

    // block broadcast
    input logic                   block_ready,
    input logic [BLOCK_TAG_W-1:0] block_tag,
    input logic [    POWER_W-1:0] power_avg,

    // measurement sample
    output logic                    meas_valid,
    output logic [SAMPLE_TAG_W-1:0] meas_sample,

    // measurement records
    input logic      rec_valid,
    input meas_rec_t rec,

    // AXI4-Stream records
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,

    output logic irq
);

  spt_block_if block_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if meas_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_host_if host_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_lpcfg_if lpcfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_stat_if stat_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_rec_if rec_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_ctl_if ctl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Host access
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign code_req[e]              = host_bus[e].code_req;
    assign code_write[e]            = host_bus[e].code_write;
    assign code_addr[e]             = host_bus[e].code_addr;
    assign code_wdata[e]            = host_bus[e].code_wdata;
    assign code_inject[e]           = host_bus[e].code_inject;
    assign host_bus[e].code_grant   = code_grant[e];
    assign host_bus[e].code_rvalid  = code_rvalid[e];
    assign host_bus[e].code_rdata   = code_rdata[e];
    assign host_bus[e].code_rerr    = code_rerr[e];
    assign cmd_valid[e]             = host_bus[e].cmd_valid;
    assign cmd[e]                   = host_bus[e].cmd;
    assign host_bus[e].evt_valid    = evt_valid[e];
    assign host_bus[e].evt          = evt[e];
  end

  // Loop processor configuration and status
  assign cfg_valid       = lpcfg_bus.cfg_valid;
  assign cfg_channel     = lpcfg_bus.cfg_channel;
  assign cfg_bank        = lpcfg_bus.cfg_bank;
  assign cfg_word        = lpcfg_bus.cfg_word;
  assign cfg_data        = lpcfg_bus.cfg_data;
  assign sess_valid      = lpcfg_bus.sess_valid;
  assign sess_channel    = lpcfg_bus.sess_channel;
  assign sess_tag        = lpcfg_bus.sess_tag;
  assign sess_running    = lpcfg_bus.sess_running;
  assign sess_gen        = lpcfg_bus.sess_gen;
  assign stat_bus.valid  = stat_valid;
  assign stat_bus.status = status;

  // Intake control
  assign intake_en            = ctl_bus.intake_en;
  assign count_wr_lo          = ctl_bus.count_wr_lo;
  assign count_wr_hi          = ctl_bus.count_wr_hi;
  assign count_wdata          = ctl_bus.count_wdata;
  assign ctl_bus.sample_count = sample_count;

  // Block broadcast and records
  assign block_bus.block_ready = block_ready;
  assign block_bus.block_tag   = block_tag;
  assign block_bus.power_avg   = power_avg;
  assign meas_valid            = meas_bus.meas_valid;
  assign meas_sample           = meas_bus.meas_sample;
  assign rec_bus.valid         = rec_valid;
  assign rec_bus.rec           = rec;

  spt_meas u_meas (
      .clk          (clk),
      .rst_n        (rst_n),
      .block        (block_bus),
      .meas         (meas_bus),
      .rec          (rec_bus),
      .ctl          (ctl_bus),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  spt_reg #(
      .NUM_ENGINES     (NUM_ENGINES),
      .VEVL_ENABLE     (VEVL_ENABLE),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_reg (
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
      .host          (host_bus),
      .lpcfg         (lpcfg_bus),
      .stat          (stat_bus),
      .ctl           (ctl_bus),
      .irq           (irq)
  );

endmodule
