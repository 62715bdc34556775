// Code word ring of the chip feed

module spt_rep_ring #(
    parameter int unsigned ADDR_W = 9
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [ADDR_W-1:0] start_addr,
    input  logic [ADDR_W-1:0] last_addr,
    input  logic              advance,
    input  logic              grant,
    input  logic              resp_valid,
    input  logic [       1:0] resp_slot,
    input  logic [      31:0] resp_data,
    output logic              request,
    output logic [ADDR_W-1:0] request_addr,
    output logic [       1:0] request_slot,
    output logic              current_valid,
    output logic [      31:0] current_word,
    output logic              filled
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned PENDING_W = 2;

  logic [   SLOT_W-1:0] size_q;
  logic                 refetch_q;
  logic [   ADDR_W-1:0] last_q;
  logic [   SLOT_W-1:0] head_q;
  logic [   SLOT_W-1:0] fill_slot_q;
  logic [   ADDR_W-1:0] fill_addr_q;
  logic [PENDING_W-1:0] pending_q;
  logic [    SLOTS-1:0] valid_q;
  logic [         31:0] word_q      [SLOTS];
  logic [   SLOT_W-1:0] arrived_q;

  logic [   SLOT_W-1:0] start_size;
  logic                 head_resp;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot,
                                                  input logic [SLOT_W-1:0] size);
    return (slot == size - 1'b1) ? '0 : slot + 1'b1;
  endfunction

  // size the ring to the word count, at most three slots
  always_comb begin
    if (last_addr >= ADDR_W'(SLOTS - 1)) start_size = SLOT_W'(SLOTS);
    else start_size = SLOT_W'(last_addr) + 1'b1;
  end

  // hand the head word to the feed, straight from the response when it lands
  assign head_resp = resp_valid && (resp_slot == head_q);
  always_comb begin
    current_valid = valid_q[0] || head_resp;
    current_word  = word_q[0];
    if (head_q == 2'd1) begin
      current_valid = valid_q[1] || head_resp;
      current_word  = word_q[1];
    end else if (head_q == 2'd2) begin
      current_valid = valid_q[2] || head_resp;
      current_word  = word_q[2];
    end
    if (head_resp) current_word = resp_data;
  end

  assign request      = (pending_q != '0);
  assign request_addr = fill_addr_q;
  assign request_slot = fill_slot_q;
  assign filled       = (arrived_q == size_q);

  // track head, fill pointer and slot validity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q      <= 2'd1;
      refetch_q   <= 1'b0;
      last_q      <= '0;
      head_q      <= '0;
      fill_slot_q <= '0;
      fill_addr_q <= '0;
      pending_q   <= '0;
      valid_q     <= '0;
      arrived_q   <= '0;
    end else if (start) begin
      size_q      <= start_size;
      // A code of four words or more refetches each slot it frees. The slot is needed again
      // only after the two words ahead of it, at least 33 chips later.
      refetch_q   <= (last_addr >= ADDR_W'(SLOTS));
      last_q      <= last_addr;
      head_q      <= '0;
      fill_slot_q <= '0;
      fill_addr_q <= start_addr;
      pending_q   <= PENDING_W'(start_size);
      valid_q     <= '0;
      arrived_q   <= '0;
    end else begin
      if (grant) begin
        fill_slot_q <= next_slot(fill_slot_q, size_q);
        fill_addr_q <= (fill_addr_q == last_q) ? '0 : fill_addr_q + 1'b1;
      end
      pending_q <= pending_q - PENDING_W'(grant) + PENDING_W'(advance && refetch_q);
      if (advance) head_q <= next_slot(head_q, size_q);
      if (resp_valid) valid_q[resp_slot] <= 1'b1;
      if (advance && refetch_q) valid_q[head_q] <= 1'b0;
      if (resp_valid && arrived_q != size_q) arrived_q <= arrived_q + 1'b1;
    end
  end

  // store returned words
  always_ff @(posedge clk) begin
    if (resp_valid) word_q[resp_slot] <= resp_data;
  end

endmodule
