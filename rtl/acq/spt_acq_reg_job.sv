// Acquisition staged job registers

module spt_acq_reg_job
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        write,
    input logic [ 3:0] word,
    input logic [31:0] data,

    output job_t job
);

  // Word index of each register from JOB_CODE
  localparam logic [3:0] WORD_CODE = 4'((REG_JOB_CODE - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_STEP = 4'((REG_JOB_STEP - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_SIZE = 4'((REG_JOB_SIZE - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_F0 = 4'((REG_JOB_F0 - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_DF = 4'((REG_JOB_DF - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_DRIFT0 = 4'((REG_JOB_DRIFT0 - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_DRIFT_STEP = 4'((REG_JOB_DRIFT_STEP - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_SCALE_FWD = 4'((REG_JOB_SCALE_FWD - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_SCALE_INV = 4'((REG_JOB_SCALE_INV - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_DETECT = 4'((REG_JOB_DETECT - REG_JOB_CODE) >> 2);
  localparam logic [3:0] WORD_TAG = 4'((REG_JOB_TAG - REG_JOB_CODE) >> 2);

  // Write the fields of the addressed register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= '0;
    end else if (write) begin
      case (word)
        WORD_CODE: begin
          job.bank <= data[0];
          job.m <= data[7:4];
          job.code_len <= data[29:16];
        end
        WORD_STEP: job.code_step <= data;
        WORD_SIZE: begin
          job.log_n <= LOG_N_W'(data[3:0]);
          job.padded <= data[4];
          job.blocks <= data[15:8];
          job.bin_count <= data[25:16];
        end
        WORD_F0: job.f0 <= data;
        WORD_DF: job.df <= data;
        WORD_DRIFT0: job.drift0 <= data;
        WORD_DRIFT_STEP: job.drift_step <= data;
        WORD_SCALE_FWD: begin
          job.scale_code <= data[15:0];
          job.scale_data <= data[31:16];
        end
        WORD_SCALE_INV: begin
          job.scale_inv <= data[15:0];
          job.mul_shift <= data[20:16];
          job.pwr_shift <= data[27:24];
        end
        WORD_DETECT: begin
          job.thr  <= data[15:0];
          job.excl <= data[23:16];
        end
        WORD_TAG: job.tag <= data[TAG_W-1:0];
        default: begin
        end
      endcase
    end
  end

endmodule
