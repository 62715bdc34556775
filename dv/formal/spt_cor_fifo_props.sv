// Dump FIFO order checker

module spt_cor_fifo_props
  import spt_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic      clk,
    input logic      rst_n,
    input logic      push_first,
    input dump_rec_t first_rec,
    input logic      push_second,
    input dump_rec_t second_rec,
    input logic      pop,
    input logic      head_valid,
    input dump_rec_t head_rec,
    input logic      room,

    // free choice of the record to follow
    input logic pick_first,
    input logic pick_second
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1) + 1;

  logic               second_in;
  logic               leave;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_next;
  logic [LEVEL_W-1:0] kept;
  logic               follow_q;
  logic [LEVEL_W-1:0] ahead_q;
  dump_rec_t          followed_q;
  logic               due;

  // Count the records held
  assign second_in  = push_first && push_second;
  assign leave      = pop && head_valid;
  assign level_next = level_q + LEVEL_W'(push_first) + LEVEL_W'(second_in) - LEVEL_W'(leave);
  assign kept       = level_q - LEVEL_W'(leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_next;
    end
  end

  // Follow one record from its push to its pop
  assign due = follow_q && leave && (ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_q <= 1'b0;
      ahead_q  <= '0;
    end else if (follow_q) begin
      if (leave) begin
        follow_q <= (ahead_q != '0);
        ahead_q  <= ahead_q - 1'b1;
      end
    end else if (push_first && pick_first) begin
      follow_q <= 1'b1;
      ahead_q  <= kept;
    end else if (second_in && pick_second) begin
      follow_q <= 1'b1;
      ahead_q  <= kept + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!follow_q && push_first && pick_first) begin
      followed_q <= first_rec;
    end else if (!follow_q && second_in && pick_second) begin
      followed_q <= second_rec;
    end
  end

`ifdef FORMAL
  // Producer pushes only with room
  m_room : assume property (@(posedge clk) !rst_n || !push_first || room);

  // Record leaves at its turn, unchanged
  a_order : assert property (@(posedge clk) !rst_n || !due || (head_rec == followed_q));

  // Records held match pushes less pops
  a_level : assert property (@(posedge clk) !rst_n || ((level_q <= LEVEL_W'(DEPTH))
                                                     && (head_valid == (level_q != '0))
                                                     && (room == (level_q <= LEVEL_W'(DEPTH - 2)))));

  // Followed record is still held
  a_held : assert property (@(posedge clk) !rst_n || !follow_q || (ahead_q < level_q));
`else
  int unsigned checks = 0;

  // Count the records checked
  always @(posedge clk) begin
    if (rst_n && due) checks <= checks + 1;
  end

  m_room : assume property (@(posedge clk) disable iff (!rst_n) push_first |-> room);

  a_order : assert property (@(posedge clk) disable iff (!rst_n) due |-> head_rec == followed_q);

  a_level : assert property (@(posedge clk) disable iff (!rst_n)
      (level_q <= LEVEL_W'(DEPTH)) && (head_valid == (level_q != '0))
      && (room == (level_q <= LEVEL_W'(DEPTH - 2))));

  a_held : assert property (@(posedge clk) disable iff (!rst_n) follow_q |-> ahead_q < level_q);
`endif

endmodule
