// Correlator engine

module spt_engine
  import spt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX     = 0,
    parameter bit          VEVL_ENABLE      = 1'b1,
    parameter bit          SECONDARY_ENABLE = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          spt_block_if.engine block,
          spt_meas_if.engine  meas,
          spt_host_if.engine  host,
          spt_dump_if.engine  dump,
          spt_upd_if.engine   upd
);

  logic [   POWER_W-1:0] power_ref;
  logic                  buf_rd_req;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic                  buf_rd_grant;
  logic                  buf_rd_valid;
  logic [BUF_WORD_W-1:0] buf_rd_data;

  spt_slot_if slot_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_corr_if corr_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_smp_buf u_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .block   (block),
      .rd_req  (buf_rd_req),
      .rd_addr (buf_rd_addr),
      .rd_grant(buf_rd_grant),
      .rd_valid(buf_rd_valid),
      .rd_data (buf_rd_data)
  );

  spt_sch #(
      .ENGINE_INDEX    (ENGINE_INDEX),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_sch (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (block),
      .meas        (meas),
      .host        (host),
      .upd         (upd),
      .slot        (slot_bus),
      .power_ref   (power_ref),
      .buf_rd_req  (buf_rd_req),
      .buf_rd_addr (buf_rd_addr),
      .buf_rd_grant(buf_rd_grant),
      .buf_rd_valid(buf_rd_valid),
      .buf_rd_data (buf_rd_data)
  );

  spt_rep #(
      .VEVL_ENABLE     (VEVL_ENABLE),
      .SECONDARY_ENABLE(SECONDARY_ENABLE)
  ) u_rep (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_bus),
      .corr (corr_bus)
  );

  spt_cor #(
      .VEVL_ENABLE(VEVL_ENABLE)
  ) u_cor (
      .clk      (clk),
      .rst_n    (rst_n),
      .corr     (corr_bus),
      .power_ref(power_ref),
      .dump     (dump)
  );

endmodule
