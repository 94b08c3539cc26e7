module ust_fp_mul_split (
    clk,
    a,
    a_cross,
    b,
    b_cross,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ust_fp_mul with the fraction of each operand given twice. a and b form the outer partial
  // products, the sign and the exponent, and a_cross and b_cross, copies of their fractions from
  // registers of their own, form the cross products. A register bit then feeds one 12 x 12
  // product instead of two. With equal copies the result is that of ust_fp_mul, in the same cycle.
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam PROD_W = 2 * MANT_W;
  localparam CALC_W = UST_EXP_W + 2;
  localparam PAD_W = CALC_W - UST_EXP_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] EXP_MAX = (1 << UST_EXP_W) - 2;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;

  input clk;
  input [UST_WIDE_W-1:0] a;
  input [UST_WIDE_FRAC_W-1:0] a_cross;
  input [UST_WIDE_W-1:0] b;
  input [UST_WIDE_FRAC_W-1:0] b_cross;
  output [UST_WIDE_W-1:0] y;

  // operand fields
  wire [UST_EXP_W-1:0] mul_a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] mul_b_exp = b[SIGN_BIT-1:EXP_LSB];
  wire mul_a_zero = (mul_a_exp == EXP_ZERO);
  wire mul_b_zero = (mul_b_exp == EXP_ZERO);
  wire mul_a_sat = (mul_a_exp == EXP_SAT);
  wire mul_b_sat = (mul_b_exp == EXP_SAT);
  wire [MANT_W-1:0] mul_a_mant = {1'b1, a[EXP_LSB-1:0]};
  wire [MANT_W-1:0] mul_b_mant = {1'b1, b[EXP_LSB-1:0]};
  wire [MANT_W-1:0] mul_a_cross_mant = {1'b1, a_cross};
  wire [MANT_W-1:0] mul_b_cross_mant = {1'b1, b_cross};
  wire signed [CALC_W-1:0] mul_exp_sum = $signed(
      {{PAD_W{1'b0}}, mul_a_exp}
  ) + $signed(
      {{PAD_W{1'b0}}, mul_b_exp}
  ) - BIAS;

  // stage 1: partial products
  reg [PART_W-1:0] mul_hh_s1;
  reg [PART_W-1:0] mul_hl_s1;
  reg [PART_W-1:0] mul_lh_s1;
  reg [PART_W-1:0] mul_ll_s1;
  reg mul_sign_s1;
  reg mul_zero_s1;
  reg mul_sat_s1;
  reg signed [CALC_W-1:0] mul_exp_s1;

  always @(posedge clk) begin
    mul_hh_s1   <= mul_a_mant[MANT_W-1:HALF_W] * mul_b_mant[MANT_W-1:HALF_W];
    mul_hl_s1   <= mul_a_cross_mant[MANT_W-1:HALF_W] * mul_b_cross_mant[HALF_W-1:0];
    mul_lh_s1   <= mul_a_cross_mant[HALF_W-1:0] * mul_b_cross_mant[MANT_W-1:HALF_W];
    mul_ll_s1   <= mul_a_mant[HALF_W-1:0] * mul_b_mant[HALF_W-1:0];
    mul_sign_s1 <= a[SIGN_BIT] ^ b[SIGN_BIT];
    mul_zero_s1 <= mul_a_zero | mul_b_zero;
    mul_sat_s1  <= mul_a_sat | mul_b_sat;
    mul_exp_s1  <= mul_exp_sum;
  end

  // stage 2: sum of partial products
  wire [PROD_W-1:0] mul_cross = {{HALF_W{1'b0}}, mul_hl_s1, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, mul_lh_s1, {HALF_W{1'b0}}};
  wire [PROD_W-1:0] mul_prod = {mul_hh_s1, mul_ll_s1} + mul_cross;

  // The low product bits are reduced to a sticky bit here, and the bits that both
  // mantissa alignments share to one all-ones flag for the rounding carry.
  wire mul_sticky_low = |mul_prod[MANT_W-3:0];
  wire mul_ones_mid = &mul_prod[PROD_W-2:MANT_W];

  // exponent ranges for an increment of 0, 1 or 2
  wire signed [CALC_W-1:0] mul_exp_inc[0:2];
  wire [2:0] mul_over;
  wire [2:0] mul_under;

  genvar inc;
  generate
    for (inc = 0; inc < 3; inc = inc + 1) begin : g_inc
      assign mul_exp_inc[inc] = mul_exp_s1 + inc;
      assign mul_over[inc] = mul_exp_inc[inc] > EXP_MAX;
      assign mul_under[inc] = mul_exp_inc[inc] < EXP_MIN;
    end
  endgenerate

  reg [PROD_W-1:MANT_W-2] mul_high_s2;
  reg mul_sticky_s2;
  reg mul_ones_s2;
  reg [UST_EXP_W-1:0] mul_exp_base_s2;
  reg [2:0] mul_over_s2;
  reg [2:0] mul_under_s2;
  reg mul_sign_s2;
  reg mul_zero_s2;
  reg mul_sat_s2;

  always @(posedge clk) begin
    mul_high_s2 <= mul_prod[PROD_W-1:MANT_W-2];
    mul_sticky_s2 <= mul_sticky_low;
    mul_ones_s2 <= mul_ones_mid;
    mul_exp_base_s2 <= mul_exp_s1[UST_EXP_W-1:0];
    mul_over_s2 <= mul_over;
    mul_under_s2 <= mul_under;
    mul_sign_s2 <= mul_sign_s1;
    mul_zero_s2 <= mul_zero_s1;
    mul_sat_s2 <= mul_sat_s1;
  end

  // stage 3: normalize and round
  wire mul_top = mul_high_s2[PROD_W-1];
  wire [UST_WIDE_FRAC_W-1:0] mul_frac = mul_top ? mul_high_s2[PROD_W-2:MANT_W] :
      mul_high_s2[PROD_W-3:MANT_W-1];
  wire mul_guard = mul_top ? mul_high_s2[MANT_W-1] : mul_high_s2[MANT_W-2];
  wire mul_sticky = mul_sticky_s2 | (mul_top & mul_high_s2[MANT_W-2]);
  wire mul_round_up = mul_guard & (mul_sticky | mul_frac[0]);
  wire mul_carry = mul_round_up & mul_ones_s2 & (mul_top | mul_high_s2[MANT_W-1]);
  wire [UST_WIDE_FRAC_W-1:0] mul_frac_rnd = mul_frac + {{(UST_WIDE_FRAC_W - 1) {1'b0}}, mul_round_up};

  // the exponent rises by one for a top product bit and by one for a rounding carry
  wire [1:0] mul_inc = {1'b0, mul_top} + {1'b0, mul_carry};
  wire [UST_EXP_W-1:0] mul_exp_rnd = mul_exp_base_s2 + {{(UST_EXP_W - 2) {1'b0}}, mul_inc};
  wire mul_exp_over = mul_top ? (mul_carry ? mul_over_s2[2] : mul_over_s2[1]) :
      (mul_carry ? mul_over_s2[1] : mul_over_s2[0]);
  wire mul_exp_under = mul_top ? (mul_carry ? mul_under_s2[2] : mul_under_s2[1]) :
      (mul_carry ? mul_under_s2[1] : mul_under_s2[0]);

  reg [UST_WIDE_W-1:0] mul_y_s3;

  always @(posedge clk) begin
    if (mul_zero_s2) begin
      mul_y_s3 <= {UST_WIDE_W{1'b0}};
    end else if (mul_sat_s2 || mul_exp_over) begin
      mul_y_s3 <= {mul_sign_s2, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else if (mul_exp_under) begin
      mul_y_s3 <= {UST_WIDE_W{1'b0}};
    end else begin
      mul_y_s3 <= {mul_sign_s2, mul_exp_rnd, mul_frac_rnd};
    end
  end

  assign y = mul_y_s3;

endmodule
