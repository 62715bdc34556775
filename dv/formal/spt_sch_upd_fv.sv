// Formal harness of the update application in the scheduler

module spt_sch_upd_fv
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   block_ready,
    input logic [BLOCK_TAG_W-1:0] block_tag,

    input logic                   cmd_valid,
    input logic [            1:0] cmd_kind,
    input logic [            2:0] cmd_lanes,
    input logic [BLOCK_TAG_W-1:0] cmd_start_block,

    input logic                   upd_valid,
    input logic [            5:0] upd_lanes,
    input logic [BLOCK_TAG_W-1:0] apply_block,

    input logic slot_done,
    input logic slot_primed,
    input logic code_rd
);

  localparam int unsigned SLOTS = 2;

  logic start_q = 1'b1;

  spt_block_if u_block (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_meas_if u_meas (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_host_if u_host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_upd_if u_upd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  spt_slot_if u_slot (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Start in reset
  always_ff @(posedge clk) start_q <= 1'b0;
  m_start :
  assume property (@(posedge clk) !start_q || !rst_n);

  // Hand over free blocks, no measurement sample
  assign u_block.wr_en       = 1'b0;
  assign u_block.wr_addr     = '0;
  assign u_block.wr_data     = '0;
  assign u_block.block_ready = block_ready;
  assign u_block.block_tag   = block_tag;
  assign u_block.power_avg   = '0;
  assign u_meas.meas_valid   = 1'b0;
  assign u_meas.meas_sample  = '0;

  // Commands to two slots with free sessions and start blocks, no code RAM access
  always_comb begin
    u_host.cmd              = '0;
    u_host.cmd.kind         = cmd_kind_e'(cmd_kind);
    u_host.cmd.slot[0]      = cmd_lanes[0];
    u_host.cmd.session[1:0] = cmd_lanes[2:1];
    u_host.cmd.start_block  = cmd_start_block;
  end

  assign u_host.cmd_valid   = cmd_valid;
  assign u_host.code_req    = 1'b0;
  assign u_host.code_write  = 1'b0;
  assign u_host.code_addr   = '0;
  assign u_host.code_wdata  = '0;
  assign u_host.code_inject = 1'b0;

  // Updates to two slots with free bits in the session and every rate
  always_comb begin
    u_upd.upd                 = '0;
    u_upd.upd.slot[0]         = upd_lanes[0];
    u_upd.upd.session[1:0]    = upd_lanes[2:1];
    u_upd.upd.code_rate[0]    = upd_lanes[3];
    u_upd.upd.carrier_rate[0] = upd_lanes[4];
    u_upd.upd.code_step[0]    = upd_lanes[5];
    u_upd.upd.apply_block     = apply_block;
  end

  assign u_upd.valid         = upd_valid;

  // The datapath ends slots and reads code at will
  assign u_slot.done         = slot_done;
  assign u_slot.primed       = slot_primed;
  assign u_slot.ctx_out      = '0;
  assign u_slot.code_rd      = code_rd;
  assign u_slot.code_rd_addr = '0;
  assign u_slot.smp_ready    = 1'b1;

  spt_sch u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (u_block),
      .meas        (u_meas),
      .host        (u_host),
      .upd         (u_upd),
      .slot        (u_slot),
      .power_ref   (),
      .buf_rd_req  (),
      .buf_rd_addr (),
      .buf_rd_grant(1'b0),
      .buf_rd_valid(1'b0),
      .buf_rd_data ('0)
  );

  spt_sch_upd_props #(
      .SLOTS(SLOTS)
  ) u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .upd_valid        (u_upd.valid),
      .upd              (u_upd.upd),
      .take             (u_dut.take),
      .take_slot        (u_dut.sel),
      .load             (u_slot.load),
      .load_slot        (u_slot.channel[SLOT_W-1:0]),
      .load_block       (u_slot.block_tag),
      .load_session     (u_slot.ctx.session),
      .load_upd_valid   (u_slot.upd_valid),
      .load_code_rate   (u_slot.upd_code_rate),
      .load_carrier_rate(u_slot.upd_carrier_rate),
      .load_code_step   (u_slot.upd_code_step)
  );

  // Lemmas that close the induction: the model holds what each mailbox holds, and the slots
  // outside the two used stay idle
  logic     [SLOTS-1:0] box_ok;
  nco_upd_t             box_next[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      box_next[s] = (u_props.write_q && (u_props.write_upd_q.slot == SLOT_W'(s)))
                  ? u_props.write_upd_q : u_props.box_q[s];
      box_ok[s] = (u_props.full_next[s] == u_dut.u_mbox.upd_held[s])
               && (!u_props.full_next[s]
                   || ((u_dut.u_mbox.upd_session[s] == box_next[s].session)
                       && (u_dut.u_mbox.upd_apply[s] == box_next[s].apply_block)
                       && (u_dut.u_mbox.upd_code_rate[s] == box_next[s].code_rate)
                       && (u_dut.u_mbox.upd_carrier_rate[s] == box_next[s].carrier_rate)
                       && (u_dut.u_mbox.upd_code_step[s] == box_next[s].code_step)));
    end
  end

  l_box :
  assert property (@(posedge clk) !rst_n || (box_ok == '1));
  l_idle :
  assert property (@(posedge clk) !rst_n
                   || (((u_dut.running | u_dut.candidates | u_dut.u_mbox.start_arm
                         | u_dut.u_mbox.upd_held) >> SLOTS) == '0));

endmodule
