// Replica chip feed

module spt_rep_feed
  import spt_pkg::*;
#(
    parameter bit SECONDARY_ENABLE = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        start,
    input  logic [     CODE_CHIP_W-1:0] start_chip,
    input  logic [     SEC_INDEX_W-1:0] start_sec,
    input  logic [     CODE_CHIP_W-1:0] code_len,
    input  logic [       SEC_LEN_W-1:0] sec_len,
    input  logic                        active,
    input  logic                        space,
    output logic                        push,
    output logic                        push_bit,
    output logic                        ready,
    output logic                        error,
    output logic                        code_rd,
    output logic [CODE_WORD_ADDR_W-1:0] code_rd_addr,
    input  logic                        code_rd_valid,
    input  logic [                31:0] code_rd_data,
    input  logic                        code_rd_err
);

  localparam int unsigned WORD_BIT_W = 5;
  localparam int unsigned CODE_RING_ADDR_W = CODE_WORD_ADDR_W;
  localparam int unsigned SEC_RING_ADDR_W = SEC_INDEX_W - WORD_BIT_W;
  localparam int unsigned TRACK_DEPTH = CODE_RD_LATENCY;

  logic [     CODE_CHIP_W-1:0] chip_q;
  logic [     SEC_INDEX_W-1:0] sec_q;
  logic [     CODE_CHIP_W-1:0] chip_last_q;
  logic [     SEC_INDEX_W-1:0] sec_last_q;
  logic                        sec_used_q;
  logic                        prefer_sec_q;
  logic [     TRACK_DEPTH-1:0] track_valid_q;
  logic [     TRACK_DEPTH-1:0] track_sec_q;
  logic [                 1:0] track_slot_q      [TRACK_DEPTH];

  logic [     CODE_CHIP_W-1:0] chip_last;
  logic [     SEC_INDEX_W-1:0] sec_last;
  logic                        sec_used;
  logic                        resp_valid;
  logic                        code_resp;
  logic                        sec_resp;

  logic                        code_request;
  logic [CODE_RING_ADDR_W-1:0] code_request_addr;
  logic [                 1:0] code_request_slot;
  logic                        code_word_valid;
  logic [                31:0] code_word;
  logic                        code_filled;
  logic                        code_grant;
  logic                        code_advance;

  logic                        sec_request;
  logic [ SEC_RING_ADDR_W-1:0] sec_request_addr;
  logic [                 1:0] sec_request_slot;
  logic                        sec_word_valid;
  logic [                31:0] sec_word;
  logic                        sec_filled;
  logic                        sec_grant;
  logic                        sec_advance;

  logic                        chip_end;
  logic                        sec_end;
  logic                        sec_bit;

  // derive the sequence ends at start
  assign chip_last    = code_len - 1'b1;
  assign sec_last     = SEC_INDEX_W'(sec_len - 1'b1);
  assign sec_used     = SECONDARY_ENABLE && (sec_len != '0);

  // route responses by the request tracker
  assign resp_valid   = code_rd_valid && track_valid_q[TRACK_DEPTH-1];
  assign code_resp    = resp_valid && !track_sec_q[TRACK_DEPTH-1];
  assign sec_resp     = resp_valid && track_sec_q[TRACK_DEPTH-1];
  assign error        = resp_valid && code_rd_err;

  // walk the chip sequence, one replica bit a cycle
  assign chip_end     = (chip_q == chip_last_q);
  assign sec_end      = (sec_q == sec_last_q);
  assign sec_bit      = sec_used_q && sec_word[sec_q[WORD_BIT_W-1:0]];
  assign push         = active && space && code_word_valid && (!sec_used_q || sec_word_valid);
  assign push_bit     = code_word[chip_q[WORD_BIT_W-1:0]] ^ sec_bit;
  assign code_advance = push && (chip_end || (&chip_q[WORD_BIT_W-1:0]));
  assign sec_advance  = push && chip_end && sec_used_q && (sec_end || (&sec_q[WORD_BIT_W-1:0]));
  assign ready        = code_filled && (!sec_used_q || sec_filled);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_q      <= '0;
      sec_q       <= '0;
      chip_last_q <= '0;
      sec_last_q  <= '0;
      sec_used_q  <= 1'b0;
    end else if (start) begin
      chip_q      <= start_chip;
      sec_q       <= start_sec;
      chip_last_q <= chip_last;
      sec_last_q  <= sec_last;
      sec_used_q  <= sec_used;
    end else if (push) begin
      if (chip_end) begin
        chip_q <= '0;
        sec_q  <= sec_end ? '0 : sec_q + 1'b1;
      end else begin
        chip_q <= chip_q + 1'b1;
      end
    end
  end

  // arbitrate the code port between the rings, round robin
  assign sec_grant = active && sec_request && sec_used_q && (!code_request || prefer_sec_q);
  assign code_grant = active && code_request && !sec_grant;
  assign code_rd = code_grant || sec_grant;
  assign code_rd_addr = sec_grant ? CODE_WORD_ADDR_W'(SEC_BASE_WORD) + CODE_WORD_ADDR_W'(sec_request_addr)
                                  : code_request_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_sec_q  <= 1'b0;
      track_valid_q <= '0;
      track_sec_q   <= '0;
    end else begin
      if (start) prefer_sec_q <= 1'b0;
      else if (code_rd) prefer_sec_q <= code_grant;
      track_valid_q <= flush ? '0 : {track_valid_q[TRACK_DEPTH-2:0], code_rd};
      track_sec_q   <= {track_sec_q[TRACK_DEPTH-2:0], sec_grant};
    end
  end

  always_ff @(posedge clk) begin
    track_slot_q[0] <= sec_grant ? sec_request_slot : code_request_slot;
    for (int stage = 1; stage < TRACK_DEPTH; stage++) begin
      track_slot_q[stage] <= track_slot_q[stage-1];
    end
  end

  // hold the spreading code words
  spt_rep_ring #(
      .ADDR_W(CODE_RING_ADDR_W)
  ) u_code_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_addr   (start_chip[CODE_CHIP_W-1:WORD_BIT_W]),
      .last_addr    (chip_last[CODE_CHIP_W-1:WORD_BIT_W]),
      .advance      (code_advance),
      .grant        (code_grant),
      .resp_valid   (code_resp),
      .resp_slot    (track_slot_q[TRACK_DEPTH-1]),
      .resp_data    (code_rd_data),
      .request      (code_request),
      .request_addr (code_request_addr),
      .request_slot (code_request_slot),
      .current_valid(code_word_valid),
      .current_word (code_word),
      .filled       (code_filled)
  );

  // hold the secondary code words
  if (SECONDARY_ENABLE) begin : g_sec
    spt_rep_ring #(
        .ADDR_W(SEC_RING_ADDR_W)
    ) u_sec_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (start),
        .start_addr   (start_sec[SEC_INDEX_W-1:WORD_BIT_W]),
        .last_addr    (sec_last[SEC_INDEX_W-1:WORD_BIT_W]),
        .advance      (sec_advance),
        .grant        (sec_grant),
        .resp_valid   (sec_resp),
        .resp_slot    (track_slot_q[TRACK_DEPTH-1]),
        .resp_data    (code_rd_data),
        .request      (sec_request),
        .request_addr (sec_request_addr),
        .request_slot (sec_request_slot),
        .current_valid(sec_word_valid),
        .current_word (sec_word),
        .filled       (sec_filled)
    );
  end else begin : g_no_sec
    logic unused_sec;
    assign unused_sec       = ^{sec_resp, sec_advance, start_sec[SEC_INDEX_W-1:WORD_BIT_W]};
    assign sec_request      = 1'b0;
    assign sec_request_addr = '0;
    assign sec_request_slot = '0;
    assign sec_word_valid   = 1'b0;
    assign sec_word         = '0;
    assign sec_filled       = 1'b1;
  end

endmodule
