module ust_jang_gate (
    clk,
    alpha,
    beta,
    gamma,
    tau,
    d,
    gamma_sq,
    alpha_beta,
    rotate,
    tiny
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // d arrives four cycles after the other operands
  localparam SIGN_BIT = UST_XWIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam PROD_W = 2 * MANT_W;
  localparam CMP_W = UST_XEXP_W + 4;
  localparam [UST_XEXP_W-1:0] XEXP_ZERO = 0;
  localparam signed [CMP_W-1:0] TEST_BASE = 2 * UST_XEXP_BIAS - UST_XEXP_BIAS + UST_WIDE_FRAC_W;
  localparam signed [CMP_W-1:0] TINY_BASE = UST_XEXP_BIAS + UST_WIDE_FRAC_W + 26;

  input clk;
  input [UST_WIDE_W-1:0] alpha;
  input [UST_WIDE_W-1:0] beta;
  input [UST_CWIDE_W-1:0] gamma;
  input [UST_WIDE_W-1:0] tau;
  // only the magnitude of d is compared
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_XWIDE_W-1:0] d;
  /* verilator lint_on UNUSEDSIGNAL */
  output [UST_XWIDE_W-1:0] gamma_sq;
  output [UST_XWIDE_W-1:0] alpha_beta;
  output rotate;
  output tiny;

  integer stage;

  // stage 1: operands
  reg [UST_WIDE_W-1:0] gt_alpha_s1;
  reg [UST_WIDE_W-1:0] gt_beta_s1;
  reg [UST_CWIDE_W-1:0] gt_gamma_s1;
  reg [UST_WIDE_W-1:0] gt_tau_s1;

  always @(posedge clk) begin
    gt_alpha_s1 <= alpha;
    gt_beta_s1  <= beta;
    gt_gamma_s1 <= gamma;
    gt_tau_s1   <= tau;
  end

  // stages 2 to 4: products at the extended exponent range, which none of them leaves
  wire [UST_XWIDE_W-1:0] gt_gr_sq;
  wire [UST_XWIDE_W-1:0] gt_gi_sq;
  wire [UST_XWIDE_W-1:0] gt_ab;
  // tau^2 is never negative
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_XWIDE_W-1:0] gt_tt;
  /* verilator lint_on UNUSEDSIGNAL */

  ust_fp_mul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_gr_sq (
      .clk(clk),
      .a  (gt_gamma_s1[UST_WIDE_W-1:0]),
      .b  (gt_gamma_s1[UST_WIDE_W-1:0]),
      .y  (gt_gr_sq)
  );

  ust_fp_mul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_gi_sq (
      .clk(clk),
      .a  (gt_gamma_s1[UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (gt_gamma_s1[UST_CWIDE_W-1:UST_WIDE_W]),
      .y  (gt_gi_sq)
  );

  ust_fp_mul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_ab (
      .clk(clk),
      .a  (gt_alpha_s1),
      .b  (gt_beta_s1),
      .y  (gt_ab)
  );

  ust_fp_mul #(
      .OUT_EXP_W(UST_XEXP_W)
  ) u_tt (
      .clk(clk),
      .a  (gt_tau_s1),
      .b  (gt_tau_s1),
      .y  (gt_tt)
  );

  // stages 5 to 8: |gamma|^2, the exact mantissa product of tau^2 and alpha beta, and d^2
  wire [UST_XWIDE_W-1:0] gt_g2;

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_g2 (
      .clk(clk),
      .a  (gt_gr_sq),
      .b  (gt_gi_sq),
      .y  (gt_g2)
  );

  wire [PROD_W-1:0] gt_tab;

  ust_jang_mant_mul u_tab (
      .clk  (clk),
      .a    ({1'b1, gt_tt[EXP_LSB-1:0]}),
      .b    ({1'b1, gt_ab[EXP_LSB-1:0]}),
      .shift(6'd0),
      .p    (gt_tab)
  );

  wire [PROD_W-1:0] gt_d_square;

  ust_jang_mant_mul u_d_sq (
      .clk  (clk),
      .a    ({1'b1, d[EXP_LSB-1:0]}),
      .b    ({1'b1, d[EXP_LSB-1:0]}),
      .shift(6'd0),
      .p    (gt_d_square)
  );

  reg [UST_XWIDE_W-1:0] gt_ab_pipe[0:3];
  reg [UST_XEXP_W-1:0] gt_tt_exp_pipe[0:3];
  reg [PROD_W-1:0] gt_tab_pipe[0:1];
  reg [PROD_W-1:0] gt_d_square_pipe[0:1];
  reg [UST_XEXP_W-1:0] gt_d_exp_pipe[0:3];

  always @(posedge clk) begin
    gt_ab_pipe[0] <= gt_ab;
    gt_tt_exp_pipe[0] <= gt_tt[SIGN_BIT-1:EXP_LSB];
    gt_d_exp_pipe[0] <= d[SIGN_BIT-1:EXP_LSB];
    for (stage = 1; stage < 4; stage = stage + 1) begin
      gt_ab_pipe[stage] <= gt_ab_pipe[stage-1];
      gt_tt_exp_pipe[stage] <= gt_tt_exp_pipe[stage-1];
      gt_d_exp_pipe[stage] <= gt_d_exp_pipe[stage-1];
    end
    gt_tab_pipe[0] <= gt_tab;
    gt_tab_pipe[1] <= gt_tab_pipe[0];
    gt_d_square_pipe[0] <= gt_d_square;
    gt_d_square_pipe[1] <= gt_d_square_pipe[0];
  end

  // stage 9: |gamma|^2 > tau^2 alpha beta, compared as g 2^k against the product of the two
  // mantissas, with both mantissa values in [2^46, 2^48) when shifted
  wire [UST_XEXP_W-1:0] gt_g2_exp = gt_g2[SIGN_BIT-1:EXP_LSB];
  wire [UST_XEXP_W-1:0] gt_ab_exp = gt_ab_pipe[3][SIGN_BIT-1:EXP_LSB];
  wire [UST_XEXP_W-1:0] gt_tt_exp = gt_tt_exp_pipe[3];
  wire [MANT_W-1:0] gt_g2_mant = {1'b1, gt_g2[EXP_LSB-1:0]};
  wire signed [CMP_W-1:0] gt_test_k = $signed(
      {4'd0, gt_g2_exp}
  ) - $signed(
      {4'd0, gt_tt_exp}
  ) - $signed(
      {4'd0, gt_ab_exp}
  ) + TEST_BASE;
  wire [PROD_W-1:0] gt_g2_shifted = {{(PROD_W - MANT_W) {1'b0}}, gt_g2_mant} <<
      (gt_test_k[0] ? 23 : 24);
  wire gt_test_near = (gt_test_k == 23) || (gt_test_k == 24);
  wire gt_rotate = (gt_g2_exp != XEXP_ZERO) && ((gt_tt_exp == XEXP_ZERO) ||
      (gt_ab_exp == XEXP_ZERO) || (gt_test_k > 24) ||
      (gt_test_near && gt_g2_shifted > gt_tab_pipe[1]));

  // stage 9: 4 |gamma|^2 < 2^-24 d^2 with d^2 exact
  wire [UST_XEXP_W-1:0] gt_d_exp = gt_d_exp_pipe[3];
  wire signed [CMP_W-1:0] gt_tiny_k = $signed(
      {4'd0, gt_g2_exp}
  ) - $signed(
      {3'd0, gt_d_exp, 1'b0}
  ) + TINY_BASE;
  wire [PROD_W-1:0] gt_g2_tiny = {{(PROD_W - MANT_W) {1'b0}}, gt_g2_mant} <<
      (gt_tiny_k[0] ? 23 : 24);
  wire gt_tiny_near = (gt_tiny_k == 23) || (gt_tiny_k == 24);
  wire gt_tiny = (gt_d_exp != XEXP_ZERO) && ((gt_g2_exp == XEXP_ZERO) || (gt_tiny_k < 23) ||
      (gt_tiny_near && gt_g2_tiny < gt_d_square_pipe[1]));

  reg gt_rotate_s9;
  reg gt_tiny_s9;

  always @(posedge clk) begin
    gt_rotate_s9 <= gt_rotate;
    gt_tiny_s9   <= gt_tiny;
  end

  assign gamma_sq = gt_g2;
  assign alpha_beta = gt_ab_pipe[3];
  assign rotate = gt_rotate_s9;
  assign tiny = gt_tiny_s9;

endmodule
