// Code banks and replica generator

module spt_acq_code
  import spt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    spt_acq_job_if.observer job,
    spt_acq_code_if.bank    code
);

  localparam int unsigned RAM_W = CODE_WORD_W + 1;
  localparam int unsigned BIT_W = $clog2(CODE_WORD_W);
  localparam int unsigned BEAT_W = LOG_L_MAX_LIMIT;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned SUB_W = PHASE_W + 1;
  localparam logic [BIT_W-1:0] LAST_BIT = BIT_W'(CODE_WORD_W - 1);

  // Job settings taken at the start
  logic                        start_take;
  logic                        busy_q;
  logic                        bank_q;
  logic [         PHASE_W-1:0] step_q;
  logic [             M_W-1:0] m_q;
  logic [           SUB_W-1:0] sub_low_q;
  logic [           SUB_W-1:0] sub_high_q;
  logic [           SUB_W-1:0] sub_step_q;
  logic [      CODE_LEN_W-1:0] chip_last_q;
  logic [CODE_WORD_ADDR_W-1:0] word_last_q;
  logic [          BEAT_W-1:0] beat_last_q;
  logic [          BEAT_W-1:0] zero_mask_q;

  // Word reads for the replica
  logic                        read_first_q;
  logic                        read_second_q;
  logic                        fetch_q;
  logic [CODE_WORD_ADDR_W-1:0] fetch_addr_q;
  logic                        replica_rd;
  logic [CODE_WORD_ADDR_W-1:0] replica_addr;
  logic                        load_first_q;
  logic                        load_next_q;
  logic [           RAM_W-1:0] replica_word;
  logic                        replica_word_bad;

  // Word buffers
  logic [     CODE_WORD_W-1:0] first_word_q;
  logic                        first_bad_q;
  logic [     CODE_WORD_W-1:0] next_word_q;
  logic                        next_bad_q;
  logic [     CODE_WORD_W-1:0] cur_word_q;
  logic                        cur_bad_q;
  logic                        fresh_q;

  // Code NCO and beat counter
  logic                        gen_q;
  logic [         PHASE_W-1:0] frac_q;
  logic [           SUB_W-1:0] sub_q;
  logic [CODE_WORD_ADDR_W-1:0] word_q;
  logic [           BIT_W-1:0] bit_q;
  logic [          BEAT_W-1:0] beat_q;
  logic [           PHASE_W:0] frac_sum;
  logic                        chip_step;
  logic                        chip_wrap;
  logic                        word_step;
  logic                        beat_final;
  logic                        beat_zero;

  // Replica outputs
  logic                        valid_q;
  logic                        zero_q;
  logic                        negative_q;
  logic                        last_q;
  logic                        parity_error_q;

  // Bank ports
  logic                        host_go;
  logic [      CODE_BANKS-1:0] ram_en;
  logic [      CODE_BANKS-1:0] ram_we;
  logic [CODE_WORD_ADDR_W-1:0] ram_addr         [CODE_BANKS];
  logic [           RAM_W-1:0] ram_rdata        [CODE_BANKS];
  logic [           RAM_W-1:0] host_word;
  logic                        host_read_q;
  logic                        host_bank_q;
  logic                        host_rvalid_q;
  logic [     CODE_WORD_W-1:0] host_rdata_q;
  logic                        host_rerror_q;

  assign start_take = code.replica_start && !busy_q;

  // Take the running job's code settings
  always_ff @(posedge clk) begin
    if (start_take) begin
      bank_q <= job.current.bank;
      step_q <= job.current.code_step;
      m_q <= job.current.m;
      chip_last_q <= job.current.code_len - 1'b1;
      word_last_q <= CODE_WORD_ADDR_W'((job.current.code_len - 1'b1) >> BIT_W);
      beat_last_q <= BEAT_W'((32'd1 << (job.current.log_n + LOG_N_W'(job.current.padded))) - 1);
      zero_mask_q <= job.current.padded ? BEAT_W'(32'd1 << job.current.log_n) : '0;
    end
  end

  // Track f * M modulo 2^33 by adding M times the step
  // M is even, so the wrap of f drops out and bit 32 gives the subcarrier sign.
  // The product takes two stages, which end before the stream's first step.
  always_ff @(posedge clk) begin
    sub_low_q  <= SUB_W'(step_q) * SUB_W'(m_q[1:0]);
    sub_high_q <= SUB_W'(step_q) * SUB_W'(m_q[3:2]);
    sub_step_q <= sub_low_q + (sub_high_q << 2);
  end

  // Sequence the start: word 0, then word 1, then the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      read_first_q <= 1'b0;
      read_second_q <= 1'b0;
      load_first_q <= 1'b0;
      load_next_q <= 1'b0;
    end else begin
      read_first_q  <= start_take;
      read_second_q <= read_first_q;
      load_first_q  <= read_first_q;
      load_next_q   <= (read_second_q && (word_last_q != '0)) || fetch_q;
      if (start_take) begin
        busy_q <= 1'b1;
      end else if (valid_q && last_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign replica_rd = read_first_q || (read_second_q && (word_last_q != '0)) || fetch_q;
  assign replica_addr = read_first_q ? '0 : read_second_q ? CODE_WORD_ADDR_W'(1) : fetch_addr_q;
  assign replica_word = ram_rdata[bank_q];
  assign replica_word_bad = ^replica_word;

  // Step the code NCO after every beat
  assign frac_sum = {1'b0, frac_q} + {1'b0, step_q};
  assign chip_step = frac_sum[PHASE_W];
  assign chip_wrap = {word_q, bit_q} == chip_last_q;
  assign word_step = chip_step && !chip_wrap && (bit_q == LAST_BIT);
  assign beat_final = beat_q == beat_last_q;
  assign beat_zero = |(beat_q & zero_mask_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_q <= 1'b0;
    end else if (read_second_q) begin
      gen_q <= 1'b1;
    end else if (gen_q && beat_final) begin
      gen_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_second_q) begin
      frac_q <= '0;
      sub_q  <= '0;
      word_q <= '0;
      bit_q  <= '0;
      beat_q <= '0;
    end else if (gen_q) begin
      frac_q <= frac_sum[PHASE_W-1:0];
      sub_q  <= sub_q + sub_step_q;
      beat_q <= beat_q + 1'b1;
      if (chip_step) begin
        if (chip_wrap) begin
          word_q <= '0;
          bit_q  <= '0;
        end else begin
          word_q <= word_q + CODE_WORD_ADDR_W'(bit_q == LAST_BIT);
          bit_q  <= bit_q + 1'b1;
        end
      end
    end
  end

  // Fetch the word after the one just entered, word 0 staying in its own buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= gen_q && !beat_final &&
          ((chip_step && chip_wrap && (word_last_q != '0)) ||
           (word_step && (word_q + 1'b1 != word_last_q)));
    end
  end

  always_ff @(posedge clk) begin
    fetch_addr_q <= chip_wrap ? CODE_WORD_ADDR_W'(1) : word_q + CODE_WORD_ADDR_W'(2);
  end

  // Fill the word buffers
  always_ff @(posedge clk) begin
    if (load_first_q) begin
      first_word_q <= replica_word[CODE_WORD_W-1:0];
      first_bad_q  <= replica_word_bad;
    end
    if (load_next_q) begin
      next_word_q <= replica_word[CODE_WORD_W-1:0];
      next_bad_q  <= replica_word_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (load_first_q) begin
      cur_word_q <= replica_word[CODE_WORD_W-1:0];
      cur_bad_q  <= replica_word_bad;
    end else if (gen_q && chip_step && chip_wrap) begin
      cur_word_q <= first_word_q;
      cur_bad_q  <= first_bad_q;
    end else if (gen_q && word_step) begin
      cur_word_q <= next_word_q;
      cur_bad_q  <= next_bad_q;
    end
  end

  // Flag a bad word once, on the first code beat that uses it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else if (load_first_q) begin
      fresh_q <= 1'b1;
    end else if (gen_q) begin
      fresh_q <= (chip_step && chip_wrap) || word_step || (fresh_q && beat_zero);
    end
  end

  // Form the beat: chip level times subcarrier, or a padding zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      zero_q <= 1'b0;
      negative_q <= 1'b0;
      last_q <= 1'b0;
      parity_error_q <= 1'b0;
    end else begin
      valid_q <= gen_q;
      zero_q <= gen_q && beat_zero;
      negative_q <= gen_q && !beat_zero && (cur_word_q[bit_q] ^ sub_q[PHASE_W]);
      last_q <= gen_q && beat_final;
      parity_error_q <= gen_q && !beat_zero && fresh_q && cur_bad_q;
    end
  end

  // Serve the host at once, unless the replica holds its bank
  assign host_go   = code.host_req && !(busy_q && (code.host_bank == bank_q));
  assign host_word = {(^code.host_wdata) ^ code.parity_invert, code.host_wdata};

  for (genvar k = 0; k < CODE_BANKS; k++) begin : g_bank
    logic replica_owns;

    assign replica_owns = busy_q && (bank_q == 1'(k));
    assign ram_en[k] = replica_owns ? replica_rd : host_go && (code.host_bank == 1'(k));
    assign ram_we[k] = !replica_owns && host_go && code.host_we && (code.host_bank == 1'(k));
    assign ram_addr[k] = replica_owns ? replica_addr : code.host_addr;

    spt_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(CODE_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[k]),
        .we   (ram_we[k]),
        .addr (ram_addr[k]),
        .wdata(host_word),
        .rdata(ram_rdata[k])
    );
  end

  // Return the host read two cycles after its grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_read_q   <= 1'b0;
      host_rvalid_q <= 1'b0;
    end else begin
      host_read_q   <= host_go && !code.host_we;
      host_rvalid_q <= host_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_go) begin
      host_bank_q <= code.host_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (host_read_q) begin
      host_rdata_q  <= ram_rdata[host_bank_q][CODE_WORD_W-1:0];
      host_rerror_q <= ^ram_rdata[host_bank_q];
    end
  end

  assign code.host_ack = host_go;
  assign code.host_rvalid = host_rvalid_q;
  assign code.host_rdata = host_rdata_q;
  assign code.host_rerror = host_rerror_q;
  assign code.replica_busy = busy_q;
  assign code.replica_valid = valid_q;
  assign code.replica_zero = zero_q;
  assign code.replica_negative = negative_q;
  assign code.replica_last = last_q;
  assign code.parity_error = parity_error_q;

endmodule
