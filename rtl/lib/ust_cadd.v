module ust_cadd (
    clk,
    a,
    b,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input [UST_CWIDE_W-1:0] a;
  input [UST_CWIDE_W-1:0] b;
  output [UST_CWIDE_W-1:0] y;

  ust_fp_add u_add_real (
      .clk(clk),
      .a  (a[UST_WIDE_W-1:0]),
      .b  (b[UST_WIDE_W-1:0]),
      .y  (y[UST_WIDE_W-1:0])
  );

  ust_fp_add u_add_imag (
      .clk(clk),
      .a  (a[UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (b[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (y[UST_CWIDE_W-1:UST_WIDE_W])
  );

endmodule
