// Sample intake and time base

module spt_smp
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       sample_valid,
    input logic [3:0] sample_i,
    input logic [3:0] sample_q,

    spt_block_if.intake block,
    spt_ctl_if.smp      ctl
);

  localparam int unsigned CODE_W = 4;
  localparam int unsigned SQUARE_W = 8;
  localparam int unsigned SAMPLE_POWER_W = SQUARE_W + 1;
  localparam int unsigned BLOCK_POWER_W = 18;
  localparam int unsigned PACK_W = BUF_WORD_W - SAMPLE_W;
  localparam int unsigned AVG_SHIFT = 4;
  localparam int unsigned FIRST_SHIFT = 8;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(BLOCK_SAMPLES - 1);
  localparam int unsigned COUNT_HALF_W = SAMPLE_COUNT_W / 2;
  localparam logic [COUNT_HALF_W-1:0] LOW_BEFORE_FULL = {{(COUNT_HALF_W - 1) {1'b1}}, 1'b0};

  logic                      accept;
  logic [SAMPLE_COUNT_W-1:0] count_q;
  logic                      low_full_q;
  logic [      OFFSET_W-1:0] offset;
  logic [      SAMPLE_W-1:0] sample_byte;

  logic [        PACK_W-1:0] pack_q;
  logic                      wr_en_q;
  logic [    BUF_ADDR_W-1:0] wr_addr_q;
  logic [    BUF_WORD_W-1:0] wr_data_q;

  logic                      taken_q;
  logic                      block_start_q;
  logic                      block_end_q;
  logic [        CODE_W-1:0] in_phase_q;
  logic [        CODE_W-1:0] quadrature_q;
  logic [SAMPLE_POWER_W-1:0] sample_power;
  logic [ BLOCK_POWER_W-1:0] block_power_q;
  logic                      sum_done_q;

  logic                      first_block_q;
  logic [       POWER_W-1:0] power_avg_q;
  logic [       POWER_W-1:0] power_ceil_q;
  logic [       POWER_W-1:0] power_keep_q;
  logic                      ready_q;
  logic [   BLOCK_TAG_W-1:0] tag_q;

  // Square of the level 2v+1 of a 4-bit code
  function automatic logic [SQUARE_W-1:0] level_square(input logic [CODE_W-1:0] code);
    logic signed [CODE_W:0] level;
    level = {code, 1'b1};
    return SQUARE_W'(level * level);
  endfunction

  assign accept = rst_n && sample_valid && ctl.intake_en;
  assign offset = count_q[OFFSET_W-1:0];
  assign sample_byte = {sample_q, sample_i};

  // Count accepted samples, or take a register write while the intake is off
  // The low half carries into the high half by a flag of its own, so that no carry runs through
  // all 64 bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      low_full_q <= 1'b0;
    end else if (accept) begin
      count_q[COUNT_HALF_W-1:0] <= count_q[COUNT_HALF_W-1:0] + 1'b1;
      if (low_full_q) begin
        count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] <= count_q[SAMPLE_COUNT_W-1:COUNT_HALF_W] + 1'b1;
      end
      low_full_q <= count_q[COUNT_HALF_W-1:0] == LOW_BEFORE_FULL;
    end else if (ctl.count_wr_lo) begin
      count_q[31:0] <= ctl.count_wdata;
      low_full_q <= &ctl.count_wdata;
    end else if (ctl.count_wr_hi) begin
      count_q[63:32] <= ctl.count_wdata;
    end
  end

  assign ctl.sample_count = count_q;

  // Pack four samples to a buffer word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= accept && (offset[1:0] == 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      case (offset[1:0])
        2'd0: pack_q[7:0] <= sample_byte;
        2'd1: pack_q[15:8] <= sample_byte;
        2'd2: pack_q[23:16] <= sample_byte;
        default: begin
          wr_data_q <= {sample_byte, pack_q};
          wr_addr_q <= {count_q[OFFSET_W], offset[OFFSET_W-1:2]};
        end
      endcase
    end
  end

  // Register the sample for the power sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      block_start_q <= 1'b0;
      block_end_q <= 1'b0;
    end else begin
      taken_q <= accept;
      block_start_q <= accept && (offset == '0);
      block_end_q <= accept && (offset == LAST_OFFSET);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_phase_q   <= sample_i;
      quadrature_q <= sample_q;
    end
  end

  // Name the block of its last sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (accept && (offset == LAST_OFFSET)) begin
      tag_q <= count_q[OFFSET_W+:BLOCK_TAG_W];
    end
  end

  assign sample_power = SAMPLE_POWER_W'(level_square(
      in_phase_q
  )) + SAMPLE_POWER_W'(level_square(
      quadrature_q
  ));

  // Sum the block power
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_power_q <= '0;
      sum_done_q <= 1'b0;
    end else begin
      sum_done_q <= block_end_q;
      if (ctl.count_wr_lo || ctl.count_wr_hi) begin
        block_power_q <= '0;
      end else if (taken_q) begin
        block_power_q <= (block_start_q ? '0 : block_power_q) + BLOCK_POWER_W'(sample_power);
      end
    end
  end

  // Update the power average at the block end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_block_q <= 1'b1;
      power_avg_q <= '0;
      ready_q <= 1'b0;
    end else begin
      ready_q <= sum_done_q;
      if (sum_done_q) begin
        first_block_q <= 1'b0;
        if (first_block_q) begin
          power_avg_q <= POWER_W'(block_power_q) << FIRST_SHIFT;
        end else begin
          power_avg_q <= power_keep_q + (POWER_W'(block_power_q) << AVG_SHIFT);
        end
      end
    end
  end

  // Precompute pa - ceil(pa / 16), which equals pa + ((256 bp - pa) >>> 4) - 16 bp
  always_ff @(posedge clk) begin
    power_ceil_q <= (power_avg_q + POWER_W'(15)) >> AVG_SHIFT;
    power_keep_q <= power_avg_q - power_ceil_q;
  end

  assign block.wr_en = wr_en_q;
  assign block.wr_addr = wr_addr_q;
  assign block.wr_data = wr_data_q;
  assign block.block_ready = ready_q;
  assign block.block_tag = tag_q;
  assign block.power_avg = power_avg_q;

endmodule
