module tb_lib;

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The cocotb test drives every input here and reads every output.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  reg clk;

  reg [UST_WIDE_W-1:0] add_a;
  reg [UST_WIDE_W-1:0] add_b;
  wire [UST_WIDE_W-1:0] add_y;

  reg [UST_WIDE_W-1:0] mul_a;
  reg [UST_WIDE_W-1:0] mul_b;
  wire [UST_WIDE_W-1:0] mul_y;

  reg [UST_CWIDE_W-1:0] cadd_a;
  reg [UST_CWIDE_W-1:0] cadd_b;
  wire [UST_CWIDE_W-1:0] cadd_y;

  reg [UST_CWIDE_W-1:0] cmul_a;
  reg [UST_CWIDE_W-1:0] cmul_b;
  reg cmul_conj_b;
  wire [UST_CWIDE_W-1:0] cmul_y;

  reg [UST_WIDE_W-1:0] narrow_a;
  wire [UST_FP24_W-1:0] narrow_y;

  reg [UST_FP24_W-1:0] widen_a;
  wire [UST_WIDE_W-1:0] widen_y;

  reg [UST_BF_MANT_W-1:0] bf_mant;
  reg [UST_BF_EXP_W-1:0] bf_exp;
  wire [UST_FP24_W-1:0] bf_y;

  reg [UST_WIDE_W-1:0] tobf_a;
  reg [UST_BF_EXP_W-1:0] tobf_exp;
  wire [UST_BF_MANT_W-1:0] tobf_mant;

  reg [UST_WIDE_W-1:0] rsqrt_a;
  wire [UST_WIDE_W-1:0] rsqrt_y;

  reg [UST_WIDE_W-1:0] rr_a;
  wire [UST_WIDE_W-1:0] rr_r;
  wire [UST_XWIDE_W-1:0] rr_q;
  wire [UST_XWIDE_W-1:0] rr_q_next;

  reg [UST_WIDE_W-1:0] fms_c;
  reg [UST_WIDE_W-1:0] fms_a;
  reg [UST_WIDE_W-1:0] fms_b;
  wire [UST_WIDE_W-1:0] fms_y;

  reg [UST_WIDE_W-1:0] mulx_a;
  reg [UST_WIDE_W-1:0] mulx_b;
  wire [UST_XWIDE_W-1:0] mulx_y;

  reg [UST_XWIDE_W-1:0] mulxx_a;
  reg [UST_XWIDE_W-1:0] mulxx_b;
  wire [UST_XWIDE_W-1:0] mulxx_y;

  reg [UST_XWIDE_W-1:0] rsqrtx_a;
  wire [UST_XWIDE_W-1:0] rsqrtx_y;

  reg [UST_XWIDE_W-1:0] addx_a;
  reg [UST_XWIDE_W-1:0] addx_b;
  wire [UST_XWIDE_W-1:0] addx_y;

  reg [UST_CWIDE_W-1:0] cmulx_a;
  reg [UST_CWIDE_W-1:0] cmulx_b;
  reg cmulx_conj_b;
  wire [UST_CXWIDE_W-1:0] cmulx_y;

  reg [UST_WIDE_W-1:0] fmsx_c;
  reg [UST_XWIDE_W-1:0] fmsx_a;
  reg [UST_XWIDE_W-1:0] fmsx_b;
  wire [UST_WIDE_W-1:0] fmsx_y;

  reg [UST_WIDE_W-1:0] log2_a;
  wire [UST_WIDE_W-1:0] log2_y;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

  ust_fp_add u_add (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .y  (add_y)
  );

  ust_fp_mul u_mul (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .y  (mul_y)
  );

  ust_cadd u_cadd (
      .clk(clk),
      .a  (cadd_a),
      .b  (cadd_b),
      .y  (cadd_y)
  );

  ust_cmul u_cmul (
      .clk    (clk),
      .a      (cmul_a),
      .b      (cmul_b),
      .b_cross(cmul_b),
      .conj_b (cmul_conj_b),
      .y      (cmul_y)
  );

  ust_fp_narrow u_narrow (
      .a(narrow_a),
      .y(narrow_y)
  );

  ust_fp_widen u_widen (
      .a(widen_a),
      .y(widen_y)
  );

  ust_bf_to_fp u_bf_to_fp (
      .mant(bf_mant),
      .exp (bf_exp),
      .y   (bf_y)
  );

  ust_fp_to_bf u_fp_to_bf (
      .a   (tobf_a),
      .exp (tobf_exp),
      .mant(tobf_mant)
  );

  ust_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (rsqrt_a),
      .y  (rsqrt_y)
  );

  ust_fp_recip_rsqrt u_recip_rsqrt (
      .clk   (clk),
      .a     (rr_a),
      .r     (rr_r),
      .q     (rr_q),
      .q_next(rr_q_next)
  );

  ust_fp_fms u_fms (
      .clk(clk),
      .c  (fms_c),
      .a  (fms_a),
      .b  (fms_b),
      .y  (fms_y)
  );

  // extended exponent, as the solver builds them
  ust_fp_mul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_mul_x (
      .clk(clk),
      .a  (mulx_a),
      .b  (mulx_b),
      .y  (mulx_y)
  );

  // extended operands too, as the search builds them
  ust_fp_mul #(
      .IN_EXP_W (UST_XEXP_W),
      .OUT_EXP_W(UST_XEXP_W)
  ) u_mul_xx (
      .clk(clk),
      .a  (mulxx_a),
      .b  (mulxx_b),
      .y  (mulxx_y)
  );

  ust_fp_rsqrt #(
      .EXP_W(UST_XEXP_W)
  ) u_rsqrt_x (
      .clk(clk),
      .a  (rsqrtx_a),
      .y  (rsqrtx_y)
  );

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_add_x (
      .clk(clk),
      .a  (addx_a),
      .b  (addx_b),
      .y  (addx_y)
  );

  ust_cmul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_cmul_x (
      .clk    (clk),
      .a      (cmulx_a),
      .b      (cmulx_b),
      .b_cross(cmulx_b),
      .conj_b (cmulx_conj_b),
      .y      (cmulx_y)
  );

  ust_fp_fms #(
      .PROD_EXP_W(UST_XEXP_W)
  ) u_fms_x (
      .clk(clk),
      .c  (fmsx_c),
      .a  (fmsx_a),
      .b  (fmsx_b),
      .y  (fmsx_y)
  );

  ust_fp_log2 u_log2 (
      .clk(clk),
      .a  (log2_a),
      .y  (log2_y)
  );

endmodule
