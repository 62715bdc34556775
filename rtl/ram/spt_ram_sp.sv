// Single-port RAM wrapper

module spt_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // Macro choice, smallest fitting shape first
  typedef enum int unsigned {
    KIND_FLOPS,
    KIND_64X256,
    KIND_128X64,
    KIND_256X32,
    KIND_256X34,
    KIND_256X64,
    KIND_2048X39
  } kind_e;

  localparam kind_e KIND = (WIDTH * DEPTH <= FLOP_LIMIT) ? KIND_FLOPS :
                           (DEPTH <= 64) ? KIND_64X256 :
                           (DEPTH <= 128) ? KIND_128X64 :
                           (DEPTH <= 256 && WIDTH <= 32) ? KIND_256X32 :
                           (DEPTH <= 256 && WIDTH <= 34) ? KIND_256X34 :
                           (DEPTH <= 1024 && WIDTH > 39) ? KIND_256X64 :
                           KIND_2048X39;

  localparam int unsigned MACRO_DEPTH = (KIND == KIND_64X256) ? 64 :
                                        (KIND == KIND_128X64) ? 128 :
                                        (KIND == KIND_2048X39) ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = (KIND == KIND_64X256) ? 256 :
                                        (KIND == KIND_128X64) ? 64 :
                                        (KIND == KIND_256X32) ? 32 :
                                        (KIND == KIND_256X34) ? 34 :
                                        (KIND == KIND_256X64) ? 64 : 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (KIND == KIND_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Store or fetch one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROWS];

    // Split the address into row and macro word
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] read_row;

      // Remember which row answers the read
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = WIDTH'(row_rdata[read_row]);
    end else begin : g_row_single
      assign rdata = WIDTH'(row_rdata[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        if (KIND == KIND_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == KIND_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == KIND_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == KIND_256X64) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end
      end
    end

  end

endmodule
