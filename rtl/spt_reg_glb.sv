// Global registers

module spt_reg_glb
  import spt_pkg::*;
  import spt_reg_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8,
    parameter bit VEVL_ENABLE = 1,
    parameter bit SECONDARY_ENABLE = 1
) (
    input logic clk,
    input logic rst_n,

    // one access a cycle from the register front end
    input  logic                   acc_valid,
    input  logic                   acc_write,
    input  logic [GLB_INDEX_W-1:0] acc_index,
    input  logic [ AXI_DATA_W-1:0] acc_wdata,
    input  logic [ AXI_STRB_W-1:0] acc_wstrb,
    output logic [ AXI_DATA_W-1:0] acc_rdata,
    output logic                   acc_error,

    spt_ctl_if.reg_side ctl,

    output logic                   parity_inject,
    output logic [BLOCK_TAG_W-1:0] fill_block,

    // interrupt causes
    input logic                          parity_set,
    input logic                          overrun_set,
    input logic                          refuse_valid,
    input logic   [       CHANNEL_W-1:0] refuse_channel,
    input cause_e                        refuse_cause,
    input logic   [NUM_CHANNELS_MAX-1:0] chan_event_set,

    output logic irq
);

  // Global register word indices
  localparam logic [GLB_INDEX_W-1:0] IDX_VERSION = GLB_INDEX_W'(GLB_VERSION >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_BUILD = GLB_INDEX_W'(GLB_BUILD >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_CONTROL = GLB_INDEX_W'(GLB_CONTROL >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_COUNT_LO = GLB_INDEX_W'(GLB_SAMPLE_COUNT_LO >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_COUNT_HI = GLB_INDEX_W'(GLB_SAMPLE_COUNT_HI >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_FILL_BLOCK = GLB_INDEX_W'(GLB_FILL_BLOCK >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_MEAS_PERIOD = GLB_INDEX_W'(GLB_MEAS_PERIOD >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_FIRST_LO = GLB_INDEX_W'(GLB_MEAS_FIRST_LO >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_FIRST_HI = GLB_INDEX_W'(GLB_MEAS_FIRST_HI >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_MEAS_CONTROL = GLB_INDEX_W'(GLB_MEAS_CONTROL >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_IRQ_STATUS = GLB_INDEX_W'(GLB_IRQ_STATUS >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_IRQ_ENABLE = GLB_INDEX_W'(GLB_IRQ_ENABLE >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_EVENT_LO = GLB_INDEX_W'(GLB_CHAN_EVENT_LO >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_EVENT_HI = GLB_INDEX_W'(GLB_CHAN_EVENT_HI >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_RECORD_DROPS = GLB_INDEX_W'(GLB_RECORD_DROPS >> 2);
  localparam logic [GLB_INDEX_W-1:0] IDX_REFUSAL = GLB_INDEX_W'(GLB_REFUSAL >> 2);

  logic                          intake_en_q;
  logic                          parity_inject_q;
  logic   [                31:0] count_hi_latch_q;
  logic                          count_wr_lo_q;
  logic                          count_wr_hi_q;
  logic   [                31:0] count_wdata_q;
  logic   [                31:0] meas_period_q;
  logic   [  SAMPLE_COUNT_W-1:0] meas_first_q;
  logic                          meas_enable_q;
  logic                          meas_restart_q;
  logic   [           IRQ_W-1:0] irq_status_q;
  logic   [           IRQ_W-1:0] irq_enable_q;
  logic   [           IRQ_W-1:0] irq_pending;
  logic   [           IRQ_W-1:0] irq_set;
  logic   [           IRQ_W-1:0] irq_clear;
  logic   [NUM_CHANNELS_MAX-1:0] chan_event_q;
  logic   [NUM_CHANNELS_MAX-1:0] chan_event_clear;
  logic   [       CHANNEL_W-1:0] refusal_channel_q;
  cause_e                        refusal_cause_q;
  logic                          irq_q;
  logic   [                31:0] old_value;
  logic   [                31:0] merged;
  logic   [                31:0] read_data;
  logic                          mapped;
  logic                          bad_write;
  logic   [      AXI_DATA_W-1:0] write_mask;

  // Apply byte strobes
  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      write_mask[8*b+:8] = {8{acc_wstrb[b]}};
    end
  end

  // Global register reads
  assign fill_block = ctl.sample_count[OFFSET_W+:BLOCK_TAG_W];

  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (acc_index)
      IDX_VERSION: read_data = DESIGN_VERSION;
      IDX_BUILD: begin
        read_data[7:0] = 8'(NUM_ENGINES);
        read_data[8]   = VEVL_ENABLE;
        read_data[9]   = SECONDARY_ENABLE;
      end
      IDX_CONTROL: begin
        read_data[CONTROL_INTAKE_EN] = intake_en_q;
        read_data[CONTROL_PARITY_INJECT] = parity_inject_q;
      end
      IDX_COUNT_LO: read_data = ctl.sample_count[31:0];
      IDX_COUNT_HI: read_data = count_hi_latch_q;
      IDX_FILL_BLOCK: read_data = fill_block;
      IDX_MEAS_PERIOD: read_data = meas_period_q;
      IDX_FIRST_LO: read_data = meas_first_q[31:0];
      IDX_FIRST_HI: read_data = meas_first_q[63:32];
      IDX_MEAS_CONTROL: read_data[0] = meas_enable_q;
      IDX_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_pending;
      IDX_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      IDX_EVENT_LO: read_data = chan_event_q[31:0];
      IDX_EVENT_HI: read_data = chan_event_q[63:32];
      IDX_RECORD_DROPS: read_data = ctl.record_drops;
      IDX_REFUSAL: begin
        read_data[CHANNEL_W-1:0] = refusal_channel_q;
        read_data[11:8] = refusal_cause_q;
      end
      default: mapped = 1'b0;
    endcase
  end

  // Merge the written bytes into the old value of a global register
  assign old_value = (acc_index == IDX_COUNT_HI) ? ctl.sample_count[63:32] : read_data;
  assign merged = (old_value & ~write_mask) | (acc_wdata & write_mask);
  assign bad_write = acc_write && (acc_index == IDX_MEAS_PERIOD) && (merged != '0)
                      && (merged < 32'(MIN_MEAS_PERIOD));

  // Global register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_en_q <= 1'b0;
      parity_inject_q <= 1'b0;
      count_hi_latch_q <= '0;
      count_wr_lo_q <= 1'b0;
      count_wr_hi_q <= 1'b0;
      meas_period_q <= '0;
      meas_first_q <= '0;
      meas_enable_q <= 1'b0;
      meas_restart_q <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      count_wr_lo_q  <= 1'b0;
      count_wr_hi_q  <= 1'b0;
      meas_restart_q <= 1'b0;
      if (acc_valid) begin
        if (acc_write) begin
          case (acc_index)
            IDX_CONTROL: begin
              intake_en_q <= merged[CONTROL_INTAKE_EN];
              parity_inject_q <= merged[CONTROL_PARITY_INJECT];
            end
            IDX_COUNT_LO: count_wr_lo_q <= !intake_en_q;
            IDX_COUNT_HI: begin
              if (!intake_en_q) begin
                count_wr_hi_q <= 1'b1;
                count_hi_latch_q <= merged;
              end
            end
            IDX_MEAS_PERIOD: begin
              if (!bad_write) begin
                meas_period_q <= merged;
              end
            end
            IDX_FIRST_LO: meas_first_q[31:0] <= merged;
            IDX_FIRST_HI: meas_first_q[63:32] <= merged;
            IDX_MEAS_CONTROL: begin
              if (acc_wstrb[0]) begin
                meas_enable_q  <= acc_wdata[0];
                meas_restart_q <= acc_wdata[0];
              end
            end
            IDX_IRQ_ENABLE: irq_enable_q <= merged[IRQ_W-1:0];
            default: ;
          endcase
        end else if (acc_index == IDX_COUNT_LO) begin
          count_hi_latch_q <= ctl.sample_count[63:32];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    count_wdata_q <= merged;
  end

  assign ctl.intake_en = intake_en_q;
  assign ctl.count_wr_lo = count_wr_lo_q;
  assign ctl.count_wr_hi = count_wr_hi_q;
  assign ctl.count_wdata = count_wdata_q;
  assign ctl.meas_enable = meas_enable_q;
  assign ctl.meas_restart = meas_restart_q;
  assign ctl.meas_period = meas_period_q;
  assign ctl.meas_first = meas_first_q;

  // Sticky causes, a new cause wins over a clear in the same cycle
  always_comb begin
    irq_clear = '0;
    chan_event_clear = '0;
    if (acc_valid && acc_write) begin
      case (acc_index)
        IDX_IRQ_STATUS: irq_clear = IRQ_W'(acc_wdata & write_mask);
        IDX_EVENT_LO: chan_event_clear[31:0] = acc_wdata & write_mask;
        IDX_EVENT_HI: chan_event_clear[63:32] = acc_wdata & write_mask;
        default: ;
      endcase
    end
    irq_clear[IRQ_CHANNEL] = 1'b0;
    irq_set = '0;
    irq_set[IRQ_PARITY] = parity_set;
    irq_set[IRQ_OVERRUN] = overrun_set;
    irq_set[IRQ_RECORD_LOSS] = ctl.record_loss;
    irq_set[IRQ_REFUSED] = refuse_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      chan_event_q <= '0;
      refusal_channel_q <= '0;
      refusal_cause_q <= CAUSE_NONE;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      chan_event_q <= (chan_event_q & ~chan_event_clear) | chan_event_set;
      if (refuse_valid) begin
        refusal_channel_q <= refuse_channel;
        refusal_cause_q   <= refuse_cause;
      end
      irq_q <= |(irq_pending & irq_enable_q);
    end
  end

  always_comb begin
    irq_pending = irq_status_q;
    irq_pending[IRQ_CHANNEL] = |chan_event_q;
  end

  assign irq = rst_n && irq_q;

  assign acc_rdata = read_data;
  assign acc_error = !mapped || bad_write;
  assign parity_inject = parity_inject_q;

endmodule
