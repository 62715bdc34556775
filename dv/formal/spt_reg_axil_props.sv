// AXI4-Lite front end progress checker

module spt_reg_axil_props
  import spt_reg_pkg::*;
#(
    parameter int unsigned DONE_LIMIT  = 4,
    parameter int unsigned WRITE_BOUND = 9,
    parameter int unsigned READ_BOUND  = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,

    input logic req_valid,
    input logic req_done
);

  localparam int unsigned WAIT_W = 8;

  logic              aw_take;
  logic              w_take;
  logic              ar_take;
  logic              b_done;
  logic              r_done;
  logic              aw_held_q;
  logic              w_held_q;
  logic              ar_held_q;
  logic              aw_held;
  logic              w_held;
  logic              write_owed;
  logic              write_start;
  logic              read_start;
  logic [WAIT_W-1:0] write_wait_q;
  logic [WAIT_W-1:0] read_wait_q;
  logic [WAIT_W-1:0] done_wait_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_done  = s_axil_bvalid && s_axil_bready;
  assign r_done  = s_axil_rvalid && s_axil_rready;

  // Track accepted requests until answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      ar_held_q <= 1'b0;
    end else begin
      aw_held_q <= (aw_held_q || aw_take) && !b_done;
      w_held_q  <= (w_held_q || w_take) && !b_done;
      ar_held_q <= (ar_held_q || ar_take) && !r_done;
    end
  end

  assign aw_held     = aw_held_q || aw_take;
  assign w_held      = w_held_q || w_take;
  assign write_owed  = aw_held_q && w_held_q;
  assign write_start = aw_held && w_held && !write_owed;
  assign read_start  = ar_take;

  // Count cycles without an answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_wait_q <= '0;
      read_wait_q  <= '0;
      done_wait_q  <= '0;
    end else begin
      if (!(aw_held && w_held) || s_axil_bvalid) begin
        write_wait_q <= '0;
      end else if (write_wait_q != '1) begin
        write_wait_q <= write_wait_q + 1'b1;
      end
      if (!(ar_held_q || ar_take) || s_axil_rvalid) begin
        read_wait_q <= '0;
      end else if (read_wait_q != '1) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
      if (!req_valid || req_done) begin
        done_wait_q <= '0;
      end else if (done_wait_q != '1) begin
        done_wait_q <= done_wait_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Master keeps its ready high
  m_ready : assume property (@(posedge clk) !rst_n || (s_axil_bready && s_axil_rready));

  // Register bank answers within DONE_LIMIT cycles, only while asked
  m_done_when_asked : assume property (@(posedge clk) !rst_n || !req_done || req_valid);
  m_done_in_time : assume property (@(posedge clk) !rst_n || !req_valid || req_done
                                    || (done_wait_q < WAIT_W'(DONE_LIMIT - 1)));

  // Response within the bound
  a_write_bound : assert property (@(posedge clk) !rst_n || (write_wait_q <= WAIT_W'(WRITE_BOUND)));
  a_read_bound : assert property (@(posedge clk) !rst_n || (read_wait_q <= WAIT_W'(READ_BOUND)));

  // One response for each request
  a_write_owed : assert property (@(posedge clk) !rst_n || !s_axil_bvalid || write_owed);
  a_read_owed : assert property (@(posedge clk) !rst_n || !s_axil_rvalid || ar_held_q);
`else
  m_ready : assume property (@(posedge clk) disable iff (!rst_n) s_axil_bready && s_axil_rready);

  m_done_when_asked : assume property (@(posedge clk) disable iff (!rst_n) req_done |-> req_valid);
  m_done_in_time : assume property (@(posedge clk) disable iff (!rst_n)
      $rose(req_valid) |-> ##[0:DONE_LIMIT-1] req_done);

  a_write_bound : assert property (@(posedge clk) disable iff (!rst_n)
      write_start |-> ##[0:WRITE_BOUND] s_axil_bvalid);
  a_read_bound : assert property (@(posedge clk) disable iff (!rst_n)
      read_start |-> ##[0:READ_BOUND] s_axil_rvalid);

  a_write_owed : assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_owed);
  a_read_owed : assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_held_q);
`endif

endmodule
