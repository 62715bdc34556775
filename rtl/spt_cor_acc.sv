// Saturating complex accumulator

module spt_cor_acc
  import spt_pkg::*;
#(
    parameter int unsigned WIPED_W = 10
) (
    input  logic                      clk,
    input  logic                      load,
    input  cacc_t                     load_acc,
    input  logic                      load_sat,
    input  logic                      step,
    input  logic                      restart,
    input  logic                      open,
    input  logic                      negate,
    input  logic signed [WIPED_W-1:0] wiped_re,
    input  logic signed [WIPED_W-1:0] wiped_im,
    output cacc_t                     acc,
    output logic                      sat
);

  localparam int unsigned TERM_W = WIPED_W + 1;
  localparam int unsigned LOW_W = TERM_W;
  localparam int unsigned LOW_SUM_W = LOW_W + 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam logic [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};

  typedef struct packed {
    logic signed [ACC_W-1:0] value;
    logic                    over;
  } part_t;

  cacc_t acc_q;
  logic  sat_q;
  part_t next_re;
  part_t next_im;

  // add one part and clamp to the 28-bit range, or start from the term alone
  // The term moves the high part by -1, 0 or +1 only, so both neighbours of the high part are
  // formed beside the low sum and picked by its carry. The carry chain then spans the low part
  // alone.
  // A restart picks the term after the adder, which keeps its wide fan-out off the chain.
  function automatic part_t add_part(input logic signed [ACC_W-1:0] base,
                                     input logic signed [WIPED_W-1:0] wiped, input logic use_term,
                                     input logic flip, input logic fresh);
    logic signed [   TERM_W-1:0] term;
    logic signed [LOW_SUM_W-1:0] low_sum;
    logic        [   HIGH_W-1:0] high;
    logic                        up;
    logic                        down;
    part_t                       part;
    term = TERM_W'(wiped);
    if (flip) term = -term;
    if (!use_term) term = '0;
    low_sum = signed'(LOW_SUM_W'(base[LOW_W-1:0])) + LOW_SUM_W'(term);
    high = base[ACC_W-1:LOW_W];
    up = !low_sum[LOW_SUM_W-1] && low_sum[LOW_W];
    down = low_sum[LOW_SUM_W-1];
    part.over = !fresh && ((up && (high == HIGH_MAX)) || (down && (high == HIGH_MIN)));
    if (fresh) part.value = ACC_W'(term);
    else if (part.over && down) part.value = {1'b1, {(ACC_W - 1) {1'b0}}};
    else if (part.over) part.value = {1'b0, {(ACC_W - 1) {1'b1}}};
    else if (up) part.value = {high + 1'b1, low_sum[LOW_W-1:0]};
    else if (down) part.value = {high - 1'b1, low_sum[LOW_W-1:0]};
    else part.value = {high, low_sum[LOW_W-1:0]};
    return part;
  endfunction

  assign next_re = add_part(acc_q.re, wiped_re, open, negate, restart);
  assign next_im = add_part(acc_q.im, wiped_im, open, negate, restart);

  always_ff @(posedge clk) begin
    if (load) begin
      acc_q <= load_acc;
      sat_q <= load_sat;
    end else if (step) begin
      acc_q.re <= next_re.value;
      acc_q.im <= next_im.value;
      sat_q    <= (sat_q && !restart) || next_re.over || next_im.over;
    end
  end

  assign acc = acc_q;
  assign sat = sat_q;

endmodule
