// Acquisition engine top level

module spt_acq_top
  import spt_acq_pkg::*;
#(
    parameter int unsigned N_MAX = 32768,
    parameter int unsigned SNAP_SAMPLES = 131072
) (
    input logic clk,
    input logic rst_n,

    input logic                 sample_valid,
    input logic [IN_CODE_W-1:0] sample_i,
    input logic [IN_CODE_W-1:0] sample_q,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [STREAM_W-1:0] m_axis_tdata,
    output logic                m_axis_tlast,

    output logic irq
);

  localparam int unsigned LOG_L_MAX = $clog2(N_MAX) + 1;

  logic [LOG_N_W-1:0] log_l;

  // Unit connections
  spt_acq_cap_if cap_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_job_if job_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_code_if code_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_snap_if snap_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_stream_if fwd_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_stream_if fwd_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_stream_if inv_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_stream_if inv_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_bin_if bin_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_res_if res_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  spt_acq_irq_if irq_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Transform length of the running job
  assign log_l = job_bus.current.log_n + LOG_N_W'(job_bus.current.padded);

  // Sample intake and snapshot
  spt_acq_in #(
      .SNAP_SAMPLES(SNAP_SAMPLES)
  ) u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample_valid),
      .sample_i    (sample_i),
      .sample_q    (sample_q),
      .cap         (cap_bus.intake),
      .snap        (snap_bus.store)
  );

  // Code banks and replica
  spt_acq_code u_code (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.observer),
      .code (code_bus.bank)
  );

  // Job queue and block sequencer
  spt_acq_seq #(
      .N_MAX(N_MAX)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.sequencer),
      .cap  (cap_bus.observer),
      .snap (snap_bus.reader),
      .code (code_bus.sequencer),
      .fwd  (fwd_in.source),
      .res  (res_bus.sequencer),
      .acc  (bin_bus.observer)
  );

  // Forward transform
  spt_acq_fft #(
      .INVERSE  (1'b0),
      .LOG_L_MAX(LOG_L_MAX)
  ) u_fwd (
      .clk  (clk),
      .rst_n(rst_n),
      .log_l(log_l),
      .in   (fwd_in.sink),
      .out  (fwd_out.source)
  );

  // Code spectrum multiply
  spt_acq_mul #(
      .N_MAX(N_MAX)
  ) u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_bus.observer),
      .in   (fwd_out.sink),
      .out  (inv_in.source),
      .res  (res_bus.multiplier)
  );

  // Inverse transform
  spt_acq_fft #(
      .INVERSE  (1'b1),
      .LOG_L_MAX(LOG_L_MAX)
  ) u_inv (
      .clk  (clk),
      .rst_n(rst_n),
      .log_l(log_l),
      .in   (inv_in.sink),
      .out  (inv_out.source)
  );

  // Power accumulation and peak search
  spt_acq_acc #(
      .N_MAX(N_MAX)
  ) u_acc (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job_bus.observer),
      .in     (inv_out.sink),
      .bin_out(bin_bus.source)
  );

  // Records, summaries and interrupt events
  spt_acq_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job_bus.observer),
      .bin_in       (bin_bus.sink),
      .seq          (res_bus.results),
      .irq          (irq_bus.source),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  // Host registers
  spt_acq_reg #(
      .N_MAX       (N_MAX),
      .SNAP_SAMPLES(SNAP_SAMPLES)
  ) u_reg (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .cap           (cap_bus.reg_side),
      .job           (job_bus.host),
      .code          (code_bus.host),
      .events        (irq_bus.sink),
      .irq           (irq)
  );

endmodule
