// Delay line of fixed length on flops or single-port RAM

module spt_acq_delay #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned LENGTH = 255
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);

  // Lines of up to 4,096 bits stay in flops, longer ones use a RAM of word pairs
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_RAM = (LENGTH * WIDTH > FLOP_LIMIT) && (LENGTH >= 8);

  if (LENGTH == 0) begin : g_wire

    logic unused_clock;
    assign unused_clock = clk ^ rst_n;
    assign out = in;

  end else if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] line_q[LENGTH];

    // Shift one place a cycle
    always_ff @(posedge clk) begin
      line_q[0] <= in;
      for (int s = 1; s < LENGTH; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end

    logic unused_reset;
    assign unused_reset = rst_n;
    assign out = line_q[LENGTH-1];

  end else begin : g_ram

    // The RAM path takes 2 PAIRS + 2 cycles, and an odd length adds one input register
    localparam int unsigned EXTRA = LENGTH % 2;
    localparam int unsigned PAIRS = (LENGTH - 2 - EXTRA) / 2;
    localparam int unsigned ADDR_W = $clog2(PAIRS);
    localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(PAIRS - 1);

    logic [WIDTH-1:0] word;
    logic phase_q;
    logic [ADDR_W-1:0] addr_q;
    logic [WIDTH-1:0] low_q;
    logic [WIDTH-1:0] high_q;
    logic [WIDTH-1:0] out_q;
    logic [2*WIDTH-1:0] rdata;

    if (EXTRA != 0) begin : g_input_reg
      logic [WIDTH-1:0] word_q;

      always_ff @(posedge clk) begin
        word_q <= in;
      end

      assign word = word_q;
    end else begin : g_input_wire
      assign word = in;
    end

    // Read a pair on phase 0, write a pair on phase 1
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_q <= 1'b0;
        addr_q  <= '0;
      end else begin
        phase_q <= !phase_q;
        if (phase_q) begin
          addr_q <= (addr_q == LAST_ADDR) ? '0 : addr_q + 1'b1;
        end
      end
    end

    spt_ram_sp #(
        .WIDTH(2 * WIDTH),
        .DEPTH(PAIRS)
    ) u_ram (
        .clk  (clk),
        .en   (1'b1),
        .we   (phase_q),
        .addr (addr_q),
        .wdata({word, low_q}),
        .rdata(rdata)
    );

    // Hold the first word of a pair until the second arrives
    always_ff @(posedge clk) begin
      if (!phase_q) begin
        low_q <= word;
      end
    end

    // Send the read pair out one word a cycle
    always_ff @(posedge clk) begin
      if (phase_q) begin
        out_q  <= rdata[WIDTH-1:0];
        high_q <= rdata[2*WIDTH-1:WIDTH];
      end else begin
        out_q <= high_q;
      end
    end

    assign out = out_q;

  end

endmodule
