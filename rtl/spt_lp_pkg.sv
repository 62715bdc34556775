// Loop processor definitions

package spt_lp_pkg;
  import spt_pkg::*;

  // LP-side configuration words, in the order of the base RAM
  localparam int unsigned BASE_WORDS = 5;
  localparam int unsigned BASE_INDEX_W = $clog2(BASE_WORDS);
  localparam logic [BASE_INDEX_W-1:0] BASE_MODE = 3'd0;
  localparam logic [BASE_INDEX_W-1:0] BASE_NOMINAL = 3'd1;
  localparam logic [BASE_INDEX_W-1:0] BASE_AID = 3'd2;
  localparam logic [BASE_INDEX_W-1:0] BASE_MON0 = 3'd3;
  localparam logic [BASE_INDEX_W-1:0] BASE_MON1 = 3'd4;
  localparam int unsigned COEF_INDEX_W = $clog2(NUM_COEF);
  localparam int unsigned COEF_W = $bits(coef_t);
  localparam int unsigned MODE_PILOT_BIT = 1;

  // Fields of the base words that a record uses
  typedef struct packed {
    logic        pilot;
    logic [31:0] code_nominal;
    logic [15:0] aid_scale;
    logic [7:0]  sig_thr;
    logic [3:0]  avg_shift;
    logic [7:0]  lock_on;
    logic [7:0]  lock_off;
    logic [15:0] pli_thr;
  } lp_cfg_t;

  // Costas wrap w(a): move the angle by half a cycle into [-1/4, 1/4)
  function automatic logic signed [ANGLE_W-1:0] costas_wrap(input logic signed [ANGLE_W-1:0] a);
    return (a[ANGLE_W-1] != a[ANGLE_W-2]) ? {~a[ANGLE_W-1], a[ANGLE_W-2:0]} : a;
  endfunction

endpackage
