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
  localparam int unsigned SUM_W = ACC_W + 1;

  typedef struct packed {
    logic signed [ACC_W-1:0] value;
    logic                    over;
  } part_t;

  cacc_t acc_q;
  logic  sat_q;
  part_t next_re;
  part_t next_im;

  // add one part and clamp to the 28-bit range
  function automatic part_t add_part(input logic signed [ACC_W-1:0] base,
                                     input logic signed [WIPED_W-1:0] wiped, input logic use_term,
                                     input logic flip);
    logic signed [TERM_W-1:0] term;
    logic signed [ SUM_W-1:0] sum;
    part_t                    part;
    term = TERM_W'(wiped);
    if (flip) term = -term;
    if (!use_term) term = '0;
    sum = SUM_W'(base) + SUM_W'(term);
    part.over = (sum[SUM_W-1] != sum[SUM_W-2]);
    if (!part.over) part.value = sum[ACC_W-1:0];
    else if (sum[SUM_W-1]) part.value = {1'b1, {(ACC_W - 1) {1'b0}}};
    else part.value = {1'b0, {(ACC_W - 1) {1'b1}}};
    return part;
  endfunction

  assign next_re = add_part(restart ? '0 : acc_q.re, wiped_re, open, negate);
  assign next_im = add_part(restart ? '0 : acc_q.im, wiped_im, open, negate);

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
