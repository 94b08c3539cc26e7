module wrap_onep (
    clk,
    a,
    b,
    y
);
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SUM_W = UST_EXP_W + 1;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;

  // smallest exponent sum of a nonzero product that ust_jang gives the unit, so that the
  // shift of the product stays at most 63
  localparam [SUM_W-1:0] EXP_SUM_MIN = 207;

  input clk;
  input [UST_WIDE_W-1:0] a;
  input [UST_WIDE_W-1:0] b;
  output [UST_WIDE_W-1:0] y;

  // Assumption at the unit's ports: a nonzero product of a and a positive b has an exponent sum
  // of at least EXP_SUM_MIN. Where an input pair breaks it, a is replaced by zero, so the proof
  // covers every input sequence that meets it.
  wire [UST_EXP_W-1:0] a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] b_exp = b[SIGN_BIT-1:EXP_LSB];
  wire zero = (a_exp == EXP_ZERO) || (b_exp == EXP_ZERO) || b[SIGN_BIT];
  wire [SUM_W-1:0] exp_sum = {1'b0, a_exp} + {1'b0, b_exp};
  wire [UST_WIDE_W-1:0] a_fit = (zero || exp_sum >= EXP_SUM_MIN) ? a : UST_WIDE_ZERO;

  ust_jang_onep u_onep (
      .clk(clk),
      .a  (a_fit),
      .b  (b),
      .y  (y)
  );

endmodule
