// Port protocol checks of spt_top

module spt_top_chk (
    input logic clk,
    input logic rst_n,

    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [19:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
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
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,

    input logic irq
);

  localparam int unsigned LAST_BEAT = spt_pkg::REC_BEATS - 1;
  localparam int unsigned LOCK_BEAT = 5;

  logic       aw_open_q;
  logic       w_open_q;
  logic       ar_open_q;
  logic [2:0] beat_q;

  logic       aw_take;
  logic       w_take;
  logic       ar_take;
  logic       b_take;
  logic       r_take;
  logic       t_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign r_take  = s_axil_rvalid && s_axil_rready;
  assign t_take  = m_axis_tvalid && m_axis_tready;

  // Track the accepted requests that still wait for a response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q <= 1'b0;
      ar_open_q <= 1'b0;
      beat_q <= '0;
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
      if (t_take) begin
        beat_q <= m_axis_tlast ? '0 : beat_q + 1'b1;
      end
    end
  end

  // Reset keeps every port quiet
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
               && !s_axil_rvalid && !m_axis_tvalid && !irq);

  // Host side holds its requests until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ));
  a_tready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tready));
  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      sample_valid
  ) && (!sample_valid || !$isunknown(
      {sample_i, sample_q}
  )));

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // A response needs its request, and one of each kind is open at most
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
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        m_axis_tvalid,
        irq
      }
  ));

  // Record beats hold until taken, and every sixth beat is the last
  a_t_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
  a_t_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tlast == (beat_q == 3'(LAST_BEAT)));
  a_t_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && (beat_q == '0) |-> m_axis_tdata[63:60] == 4'h1);
  a_t_lock_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && (beat_q == 3'(LOCK_BEAT)) |-> m_axis_tdata[63:32] == '0);

endmodule
