module ust_cmul (
    clk,
    a,
    b,
    conj_b,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;

  input clk;
  input [UST_CWIDE_W-1:0] a;
  input [UST_CWIDE_W-1:0] b;
  input conj_b;
  output [UST_CWIDE_W-1:0] y;

  wire [UST_WIDE_W-1:0] cmul_a_real = a[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_a_imag = a[UST_CWIDE_W-1:UST_WIDE_W];
  wire [UST_WIDE_W-1:0] cmul_b_real = b[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] cmul_b_imag = {b[UST_CWIDE_W-1] ^ conj_b, b[UST_CWIDE_W-2:UST_WIDE_W]};

  wire [UST_WIDE_W-1:0] cmul_rr;
  wire [UST_WIDE_W-1:0] cmul_ii;
  wire [UST_WIDE_W-1:0] cmul_ri;
  wire [UST_WIDE_W-1:0] cmul_ir;

  // real products
  ust_fp_mul u_mul_rr (
      .clk(clk),
      .a  (cmul_a_real),
      .b  (cmul_b_real),
      .y  (cmul_rr)
  );

  ust_fp_mul u_mul_ii (
      .clk(clk),
      .a  (cmul_a_imag),
      .b  (cmul_b_imag),
      .y  (cmul_ii)
  );

  ust_fp_mul u_mul_ri (
      .clk(clk),
      .a  (cmul_a_real),
      .b  (cmul_b_imag),
      .y  (cmul_ri)
  );

  ust_fp_mul u_mul_ir (
      .clk(clk),
      .a  (cmul_a_imag),
      .b  (cmul_b_real),
      .y  (cmul_ir)
  );

  // sums
  ust_fp_add u_add_real (
      .clk(clk),
      .a  (cmul_rr),
      .b  ({~cmul_ii[SIGN_BIT], cmul_ii[SIGN_BIT-1:0]}),
      .y  (y[UST_WIDE_W-1:0])
  );

  ust_fp_add u_add_imag (
      .clk(clk),
      .a  (cmul_ri),
      .b  (cmul_ir),
      .y  (y[UST_CWIDE_W-1:UST_WIDE_W])
  );

endmodule
