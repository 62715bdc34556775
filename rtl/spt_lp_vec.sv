// PCF vectors for the CORDIC

module spt_lp_vec
  import spt_pkg::*;
  import spt_lp_pkg::*;
#(
    parameter bit VEVL_ENABLE = 1,
    parameter int unsigned TAG_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic     [TAG_W-1:0] start_tag,
    input acc_set_t             start_acc,
    input logic     [      7:0] start_kappa,

    output logic                     busy,
    output logic                     out_valid,
    output logic        [ TAG_W-1:0] out_tag,
    output logic        [PASS_W-1:0] out_pass,
    output logic signed [ ACC_W-1:0] out_re,
    output logic signed [ ACC_W-1:0] out_im
);

  localparam int unsigned PASSES = VEVL_ENABLE ? 13 : 11;
  localparam int unsigned STAGES = 5;
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned PART_W = HALF_W + 8;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned QUARTER_PROD_W = QUARTER_W + 9;
  localparam int unsigned MIX_W = ACC_W + 9;

  typedef enum logic [1:0] {
    OP_PASS,
    OP_HALF_SUM,
    OP_MIX
  } vec_op_e;

  typedef logic [PART_W-1:0] low_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [QUARTER_PROD_W-1:0] quarter_t;

  logic                  running_q;
  logic     [PASS_W-1:0] pass_q;
  logic     [ TAG_W-1:0] tag_q;
  acc_set_t              acc_q;
  logic     [       7:0] kappa_q;

  vec_op_e               op_sel;
  cacc_t                 first_sel;
  cacc_t                 second_sel;

  logic                  valid_q     [  1:STAGES];
  logic     [ TAG_W-1:0] tag_s       [  1:STAGES];
  logic     [PASS_W-1:0] pass_s      [  1:STAGES];
  vec_op_e               op_s        [1:STAGES-1];
  cacc_t                 first_1;
  cacc_t                 second_q    [       1:4];
  logic     [       7:0] kappa_1;
  cacc_t                 plain_q     [       2:4];
  quarter_t              quarter_re_2[  QUARTERS];
  quarter_t              quarter_im_2[  QUARTERS];
  low_t                  low_re_3;
  low_t                  low_im_3;
  part_t                 high_re_3;
  part_t                 high_im_3;
  mix_t                  mix_re_4;
  mix_t                  mix_im_4;

  // k z1 + 256 z2 with k z1 in four 8 x 7 parts, joined into two 8 x 14 parts
  function automatic quarter_t quarter_part(input logic [7:0] k, input logic [ACC_W-1:0] z,
                                            input int unsigned index);
    logic [QUARTER_W-1:0] chunk;
    chunk = z[index*QUARTER_W+:QUARTER_W];
    if (index == QUARTERS - 1) begin
      return $signed({1'b0, k}) * $signed(chunk);
    end
    return $signed({1'b0, k}) * $signed({1'b0, chunk});
  endfunction

  function automatic low_t low_part(input quarter_t lower, input quarter_t upper);
    return low_t'(lower) + (low_t'(upper) << QUARTER_W);
  endfunction

  function automatic part_t high_part(input quarter_t lower, input quarter_t upper);
    return part_t'(lower) + (part_t'(upper) <<< QUARTER_W);
  endfunction

  function automatic mix_t join_parts(input part_t high, input low_t low);
    logic signed [MIX_W-HALF_W-1:0] upper;
    upper = (MIX_W - HALF_W)'(high) + (MIX_W - HALF_W)'($signed({1'b0, low[PART_W-1:HALF_W]}));
    return $signed({upper, low[HALF_W-1:0]});
  endfunction

  // Step through the passes of one dump
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
      end else if (running_q && (pass_q == PASS_W'(PASSES - 1))) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pass_q  <= '0;
      tag_q   <= start_tag;
      acc_q   <= start_acc;
      kappa_q <= start_kappa;
    end else if (running_q) begin
      pass_q <= pass_q + 1'b1;
    end
  end

  assign busy = running_q;

  // Choose the operands of this pass
  always_comb begin
    op_sel     = OP_PASS;
    first_sel  = acc_q[CORR_P];
    second_sel = acc_q[CORR_E2];
    case (pass_q)
      PASS_E1: first_sel = acc_q[CORR_E1];
      PASS_E2: first_sel = acc_q[CORR_E2];
      PASS_L1: first_sel = acc_q[CORR_L1];
      PASS_L2: first_sel = acc_q[CORR_L2];
      PASS_VE: first_sel = acc_q[CORR_VE];
      PASS_VL: first_sel = acc_q[CORR_VL];
      PASS_CE: begin
        op_sel    = OP_HALF_SUM;
        first_sel = acc_q[CORR_E1];
      end
      PASS_CL: begin
        op_sel     = OP_HALF_SUM;
        first_sel  = acc_q[CORR_L1];
        second_sel = acc_q[CORR_L2];
      end
      PASS_AE: begin
        op_sel    = OP_MIX;
        first_sel = acc_q[CORR_E1];
      end
      PASS_BE: begin
        op_sel     = OP_MIX;
        first_sel  = acc_q[CORR_E2];
        second_sel = acc_q[CORR_E1];
      end
      PASS_AL: begin
        op_sel     = OP_MIX;
        first_sel  = acc_q[CORR_L1];
        second_sel = acc_q[CORR_L2];
      end
      PASS_BL: begin
        op_sel     = OP_MIX;
        first_sel  = acc_q[CORR_L2];
        second_sel = acc_q[CORR_L1];
      end
      default: first_sel = acc_q[CORR_P];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= STAGES; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[1] <= running_q;
      for (int s = 2; s <= STAGES; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_s[1]    <= tag_q;
    pass_s[1]   <= pass_q;
    op_s[1]     <= op_sel;
    first_1     <= first_sel;
    second_q[1] <= second_sel;
    kappa_1     <= kappa_q;
    for (int s = 2; s <= STAGES; s++) begin
      tag_s[s]  <= tag_s[s-1];
      pass_s[s] <= pass_s[s-1];
    end
    for (int s = 2; s < STAGES; s++) begin
      op_s[s] <= op_s[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      second_q[s] <= second_q[s-1];
    end
  end

  // Half sums and plain vectors, or the kappa products in parts
  always_ff @(posedge clk) begin
    if (op_s[1] == OP_HALF_SUM) begin
      plain_q[2].re <= ACC_W'(((ACC_W + 1)'(first_1.re) + (ACC_W + 1)'(second_q[1].re)) >>> 1);
      plain_q[2].im <= ACC_W'(((ACC_W + 1)'(first_1.im) + (ACC_W + 1)'(second_q[1].im)) >>> 1);
    end else begin
      plain_q[2] <= first_1;
    end
    for (int q = 0; q < QUARTERS; q++) begin
      quarter_re_2[q] <= quarter_part(kappa_1, first_1.re, q);
      quarter_im_2[q] <= quarter_part(kappa_1, first_1.im, q);
    end
  end

  // Join the parts in pairs, then the pairs
  always_ff @(posedge clk) begin
    plain_q[3] <= plain_q[2];
    low_re_3   <= low_part(quarter_re_2[0], quarter_re_2[1]);
    low_im_3   <= low_part(quarter_im_2[0], quarter_im_2[1]);
    high_re_3  <= high_part(quarter_re_2[2], quarter_re_2[3]);
    high_im_3  <= high_part(quarter_im_2[2], quarter_im_2[3]);
  end

  always_ff @(posedge clk) begin
    plain_q[4] <= plain_q[3];
    mix_re_4   <= join_parts(high_re_3, low_re_3);
    mix_im_4   <= join_parts(high_im_3, low_im_3);
  end

  // Add 256 z2 and scale by 2^-9
  always_ff @(posedge clk) begin
    if (op_s[4] == OP_MIX) begin
      out_re <= ACC_W'((mix_re_4 + (MIX_W'(second_q[4].re) <<< 8)) >>> 9);
      out_im <= ACC_W'((mix_im_4 + (MIX_W'(second_q[4].im) <<< 8)) >>> 9);
    end else begin
      out_re <= plain_q[4].re;
      out_im <= plain_q[4].im;
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_tag   = tag_s[STAGES];
  assign out_pass  = pass_s[STAGES];

endmodule
