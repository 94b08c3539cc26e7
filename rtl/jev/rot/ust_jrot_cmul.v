module ust_jrot_cmul (
    clk,
    a,
    a_cross,
    b,
    b_cross,
    conj_b,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter OUT_EXP_W = UST_EXP_W;

  localparam OUT_W = 1 + OUT_EXP_W + UST_WIDE_FRAC_W;

  input clk;
  input [UST_CWIDE_W-1:0] a;
  input [UST_CWIDE_W-1:0] a_cross;
  input [UST_CWIDE_W-1:0] b;
  input [UST_CWIDE_W-1:0] b_cross;
  input conj_b;
  output [2*OUT_W-1:0] y;

  wire [UST_WIDE_W-1:0] cmul_a_real = a[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_a_imag = a[UST_CWIDE_W-1:UST_WIDE_W];
  wire [UST_WIDE_W-1:0] cmul_b_real = b[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_b_imag = {b[UST_CWIDE_W-1] ^ conj_b, b[UST_CWIDE_W-2:UST_WIDE_W]};

  // The cross products take a_cross and b_cross, copies of a and b from registers of their own,
  // so that every operand bit feeds exactly one multiplier.
  wire [UST_WIDE_W-1:0] cmul_ax_real = a_cross[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_ax_imag = a_cross[UST_CWIDE_W-1:UST_WIDE_W];
  wire [UST_WIDE_W-1:0] cmul_bx_real = b_cross[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_bx_imag = {
    b_cross[UST_CWIDE_W-1] ^ conj_b, b_cross[UST_CWIDE_W-2:UST_WIDE_W]
  };

  wire [OUT_W-1:0] cmul_rr;
  wire [OUT_W-1:0] cmul_ii;
  wire [OUT_W-1:0] cmul_ri;
  wire [OUT_W-1:0] cmul_ir;

  // real products
  ust_jev_mul #(
      .OUT_EXP_W(OUT_EXP_W)
  ) u_mul_rr (
      .clk(clk),
      .a  (cmul_a_real),
      .b  (cmul_b_real),
      .y  (cmul_rr)
  );

  ust_jev_mul #(
      .OUT_EXP_W(OUT_EXP_W)
  ) u_mul_ii (
      .clk(clk),
      .a  (cmul_a_imag),
      .b  (cmul_b_imag),
      .y  (cmul_ii)
  );

  ust_jev_mul #(
      .OUT_EXP_W(OUT_EXP_W)
  ) u_mul_ri (
      .clk(clk),
      .a  (cmul_ax_real),
      .b  (cmul_bx_imag),
      .y  (cmul_ri)
  );

  ust_jev_mul #(
      .OUT_EXP_W(OUT_EXP_W)
  ) u_mul_ir (
      .clk(clk),
      .a  (cmul_ax_imag),
      .b  (cmul_bx_real),
      .y  (cmul_ir)
  );

  // sums
  ust_fp_add #(
      .EXP_W(OUT_EXP_W)
  ) u_add_real (
      .clk(clk),
      .a  (cmul_rr),
      .b  ({~cmul_ii[OUT_W-1], cmul_ii[OUT_W-2:0]}),
      .y  (y[OUT_W-1:0])
  );

  ust_fp_add #(
      .EXP_W(OUT_EXP_W)
  ) u_add_imag (
      .clk(clk),
      .a  (cmul_ri),
      .b  (cmul_ir),
      .y  (y[2*OUT_W-1:OUT_W])
  );

endmodule
