// Channel-state RAM with prefetch and write-back

module spt_sch_ctx
  import spt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // next slot to prefetch
    input logic              target_valid,
    input logic [SLOT_W-1:0] target_slot,
    input logic              target_hold,

    // prefetched context
    input  logic                   consume,
    input  logic      [SLOT_W-1:0] consume_slot,
    input  logic                   flush,
    output logic                   prefetch_valid,
    output logic      [SLOT_W-1:0] prefetch_slot,
    output chan_ctx_t              prefetch_ctx,
    output logic                   prefetch_err,

    // write-back at slot drain
    input logic                   wb_en,
    input logic      [SLOT_W-1:0] wb_slot_in,
    input chan_ctx_t              wb_ctx_in
);

  localparam int unsigned CTX_W = $bits(chan_ctx_t);
  localparam int unsigned RAM_W = 256;
  localparam int unsigned DATA_W = RAM_W - 1;
  localparam int unsigned WORDS = (CTX_W + DATA_W - 1) / DATA_W;
  localparam int unsigned WORD_W = 2;
  localparam int unsigned RAM_DEPTH = CHANNELS_PER_ENGINE << WORD_W;
  localparam int unsigned RAM_ADDR_W = SLOT_W + WORD_W;
  localparam int unsigned PAD_W = WORDS * DATA_W;
  localparam int unsigned SPLIT_W = (1 << WORD_W) * DATA_W;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(WORDS - 1);

  // write-back register
  chan_ctx_t                               wb_ctx;
  logic      [     SLOT_W-1:0]             wb_slot;
  logic                                    wb_valid;
  logic                                    wb_busy;
  logic      [     WORD_W-1:0]             wb_word;
  logic      [(1<<WORD_W)-1:0][DATA_W-1:0] wb_split;

  // prefetch sequence
  logic                                    rd_busy;
  logic      [     WORD_W-1:0]             rd_word;
  logic                                    rd_cancel;
  logic                                    capture;
  logic                                    capture_last;
  logic      [      PAD_W-1:0]             prefetch_shift;

  // RAM port
  logic                                    ram_en;
  logic                                    ram_we;
  logic      [ RAM_ADDR_W-1:0]             ram_addr;
  logic      [      RAM_W-1:0]             ram_wdata;
  logic      [      RAM_W-1:0]             ram_rdata;
  logic      [     DATA_W-1:0]             wb_data;
  logic                                    rd_issue;
  logic                                    fetch_need;
  logic                                    fetch_forward;
  logic                                    fetch_read;

  // Decide how the target context arrives
  assign fetch_need = target_valid && !target_hold && !consume && !flush && !rd_busy && !capture
      && !(prefetch_valid && (prefetch_slot == target_slot));
  assign fetch_forward = fetch_need && wb_valid && (wb_slot == target_slot);
  assign fetch_read = fetch_need && !fetch_forward;

  // Share the port, write-back first
  assign wb_split = SPLIT_W'(wb_ctx);
  assign wb_data = wb_split[wb_word];
  assign rd_issue = rd_busy && !wb_busy;
  assign ram_en = wb_busy || rd_busy;
  assign ram_we = wb_busy;
  assign ram_addr = wb_busy ? {wb_slot, wb_word} : {prefetch_slot, rd_word};
  assign ram_wdata = {^wb_data, wb_data};

  spt_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Write back the drained context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_busy  <= 1'b0;
      wb_word  <= '0;
      wb_slot  <= '0;
    end else if (wb_en) begin
      wb_valid <= 1'b1;
      wb_busy  <= 1'b1;
      wb_word  <= '0;
      wb_slot  <= wb_slot_in;
    end else if (wb_busy) begin
      wb_word <= wb_word + 1'b1;
      if (wb_word == LAST_WORD) wb_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_en) wb_ctx <= wb_ctx_in;
  end

  // Read the target context word by word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy        <= 1'b0;
      rd_word        <= '0;
      rd_cancel      <= 1'b0;
      capture        <= 1'b0;
      capture_last   <= 1'b0;
      prefetch_valid <= 1'b0;
      prefetch_slot  <= '0;
      prefetch_err   <= 1'b0;
    end else begin
      capture      <= rd_issue;
      capture_last <= rd_issue && (rd_word == LAST_WORD);

      if (rd_issue) begin
        rd_word <= rd_word + 1'b1;
        if (rd_word == LAST_WORD) rd_busy <= 1'b0;
      end

      if (capture) prefetch_err <= prefetch_err | (^ram_rdata);
      if (capture_last) prefetch_valid <= !rd_cancel;

      if (fetch_read) begin
        rd_busy        <= 1'b1;
        rd_word        <= '0;
        rd_cancel      <= 1'b0;
        prefetch_valid <= 1'b0;
        prefetch_slot  <= target_slot;
        prefetch_err   <= 1'b0;
      end

      if (fetch_forward) begin
        prefetch_valid <= 1'b1;
        prefetch_slot  <= target_slot;
        prefetch_err   <= 1'b0;
      end

      // Drop a prefetch that its slot's load has made stale
      if (consume && (prefetch_slot == consume_slot)) begin
        prefetch_valid <= 1'b0;
        if (rd_busy || capture) rd_cancel <= 1'b1;
      end
      if (flush) begin
        prefetch_valid <= 1'b0;
        if (rd_busy || capture) rd_cancel <= 1'b1;
      end
    end
  end

  // Shift the context in, word 0 first
  always_ff @(posedge clk) begin
    if (fetch_forward) prefetch_shift <= PAD_W'(wb_ctx);
    else if (capture) prefetch_shift <= {ram_rdata[DATA_W-1:0], prefetch_shift[PAD_W-1:DATA_W]};
  end

  assign prefetch_ctx = chan_ctx_t'(prefetch_shift[CTX_W-1:0]);

endmodule
