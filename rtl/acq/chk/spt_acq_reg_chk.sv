// Acquisition register checker

module spt_acq_reg_chk
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic             irq,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,

    input logic        code_req,
    input logic        code_ack,
    input logic        code_we,
    input logic        code_bank,
    input logic [ 8:0] code_addr,
    input logic [31:0] code_wdata,
    input logic        snap_req,
    input logic        snap_ack,
    input logic [15:0] snap_addr,

    input logic capture_start,
    input logic push,
    input logic abort,
    input logic pwr_restart
);

  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  // Follow the open requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_open_q <= 1'b1;
      end else if (b_take) begin
        aw_open_q <= 1'b0;
      end
      if (w_take) begin
        w_open_q <= 1'b1;
      end else if (b_take) begin
        w_open_q <= 1'b0;
      end
      if (ar_take) begin
        ar_open_q <= 1'b1;
      end else if (r_take) begin
        ar_open_q <= 1'b0;
      end
    end
  end

  // Keep the slave quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
               && !s_axil_rvalid && !irq);

  // Hold the responses until taken. The antecedents sample rst_n as well,
  // because a one-cycle reset ends before the asynchronous disable sees it.
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Answer only what was asked, one write and one read at a time
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q && w_open_q);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(aw_take && aw_open_q) && !(w_take && w_open_q));
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take && ar_open_q));
  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!s_axil_bvalid || !s_axil_bresp[0]) && (!s_axil_rvalid || !s_axil_rresp[0]));

  // Raise irq exactly for the enabled causes
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // Hold the window requests until acknowledged
  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && code_req && !code_ack |=> code_req && $stable(
      {code_we, code_bank, code_addr, code_wdata}
  ));
  a_code_addr :
  assert property (@(posedge clk) disable iff (!rst_n) code_req |-> code_addr < 9'(CODE_WORDS));
  a_snap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && snap_req && !snap_ack |=> snap_req && $stable(
      snap_addr
  ));
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) !(code_req && snap_req));

  // Give each command as a single pulse, one command at a time
  a_capture_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && capture_start |=> !capture_start);
  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push |=> !push);
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && abort |=> !abort);
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {capture_start, push, abort, pwr_restart}
  ));

endmodule
