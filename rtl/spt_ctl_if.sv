// Register control of the intake and the measurement unit

interface spt_ctl_if
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // intake
  logic                      intake_en;
  logic                      count_wr_lo;
  logic                      count_wr_hi;
  logic [              31:0] count_wdata;
  logic [SAMPLE_COUNT_W-1:0] sample_count;

  // measurement sequence
  logic                      meas_enable;
  logic                      meas_restart;
  logic [              31:0] meas_period;
  logic [SAMPLE_COUNT_W-1:0] meas_first;

  // record FIFO
  logic [              31:0] record_drops;
  logic                      record_loss;

  modport reg_side(
      output intake_en,
      output count_wr_lo,
      output count_wr_hi,
      output count_wdata,
      input sample_count,
      output meas_enable,
      output meas_restart,
      output meas_period,
      output meas_first,
      input record_drops,
      input record_loss
  );

  modport smp(
      input intake_en,
      input count_wr_lo,
      input count_wr_hi,
      input count_wdata,
      output sample_count
  );

  modport meas(
      input sample_count,
      input meas_enable,
      input meas_restart,
      input meas_period,
      input meas_first,
      output record_drops,
      output record_loss
  );

endinterface
