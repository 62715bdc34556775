// Acquisition engine port checker

module spt_acq_top_chk
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,

    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic [STREAM_W-1:0] m_axis_tdata,
    input logic                m_axis_tlast,

    input logic irq
);

  // Keep every port quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
               && !s_axil_rvalid && !m_axis_tvalid && !irq);

  // Hold a record beat until the stream takes it. The antecedent samples
  // rst_n as well, because a one-cycle reset ends before the disable sees it.
  a_t_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_t_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_axis_tvalid
  ) && (!m_axis_tvalid || !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  )));

endmodule
