// Interrupt events from the results unit

interface spt_acq_irq_if (
  input logic clk,
  input logic rst_n
);

  logic job_done;
  logic detect;
  logic parity;

  modport source (
    output job_done,
    output detect,
    output parity
  );

  modport sink (
    input job_done,
    input detect,
    input parity
  );

endinterface
