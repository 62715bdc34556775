// Loop processor layout block

module spt_pnr_lp
  import spt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8,
    parameter bit          VEVL_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // dump streams
    input  logic      [NUM_ENGINES-1:0] dump_valid,
    input  dump_rec_t [NUM_ENGINES-1:0] dump_rec,
    output logic      [NUM_ENGINES-1:0] dump_ready,

    // NCO updates
    output logic     [NUM_ENGINES-1:0] upd_valid,
    output nco_upd_t [NUM_ENGINES-1:0] upd,

    // configuration and sessions
    input logic                  cfg_valid,
    input logic [ CHANNEL_W-1:0] cfg_channel,
    input logic                  cfg_bank,
    input logic [CFG_WORD_W-1:0] cfg_word,
    input logic [          31:0] cfg_data,
    input logic                  sess_valid,
    input logic [ CHANNEL_W-1:0] sess_channel,
    input logic [ SESSION_W-1:0] sess_tag,
    input logic                  sess_running,
    input logic [     GEN_W-1:0] sess_gen,

    // status
    output logic       stat_valid,
    output lp_status_t status,

    // measurement records
    output logic      rec_valid,
    output meas_rec_t rec
);

  spt_dump_if dump_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if upd_bus[NUM_ENGINES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_lpcfg_if cfg_bus (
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

  // Engine streams
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign dump_bus[e].valid = dump_valid[e];
    assign dump_bus[e].rec   = dump_rec[e];
    assign dump_ready[e]     = dump_bus[e].ready;
    assign upd_valid[e]      = upd_bus[e].valid;
    assign upd[e]            = upd_bus[e].upd;
  end

  // Configuration and sessions
  assign cfg_bus.cfg_valid    = cfg_valid;
  assign cfg_bus.cfg_channel  = cfg_channel;
  assign cfg_bus.cfg_bank     = cfg_bank;
  assign cfg_bus.cfg_word     = cfg_word;
  assign cfg_bus.cfg_data     = cfg_data;
  assign cfg_bus.sess_valid   = sess_valid;
  assign cfg_bus.sess_channel = sess_channel;
  assign cfg_bus.sess_tag     = sess_tag;
  assign cfg_bus.sess_running = sess_running;
  assign cfg_bus.sess_gen     = sess_gen;

  // Status and records
  assign stat_valid = stat_bus.valid;
  assign status     = stat_bus.status;
  assign rec_valid  = rec_bus.valid;
  assign rec        = rec_bus.rec;

  spt_lp #(
      .NUM_ENGINES(NUM_ENGINES),
      .VEVL_ENABLE(VEVL_ENABLE)
  ) u_lp (
      .clk  (clk),
      .rst_n(rst_n),
      .dump (dump_bus),
      .upd  (upd_bus),
      .cfg  (cfg_bus),
      .stat (stat_bus),
      .rec  (rec_bus)
  );

endmodule
