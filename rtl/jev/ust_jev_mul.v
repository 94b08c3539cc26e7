module ust_jev_mul (
    clk,
    a,
    b,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The library multiplier with its partial products formed over two cycles (12 x 6 bits, then
  // 12 x 12), because a 12 x 12 product from a register with a large fan-out misses the clock
  // at the slow corner. The result equals that of ust_fp_mul, one cycle later.
  parameter OUT_EXP_W = UST_EXP_W;

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam OUT_W = 1 + OUT_EXP_W + UST_WIDE_FRAC_W;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam QUARTER_W = HALF_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam SUB_W = HALF_W + QUARTER_W;
  localparam PROD_W = 2 * MANT_W;
  localparam CALC_W = OUT_EXP_W + 2;
  localparam PAD_W = CALC_W - UST_EXP_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [OUT_EXP_W-1:0] OUT_SAT = {OUT_EXP_W{1'b1}};
  localparam signed [CALC_W-1:0] BIAS = 2 * UST_EXP_BIAS - ((1 << (OUT_EXP_W - 1)) - 1);
  localparam signed [CALC_W-1:0] EXP_MAX = (1 << OUT_EXP_W) - 2;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;

  input clk;
  input [UST_WIDE_W-1:0] a;
  input [UST_WIDE_W-1:0] b;
  output [OUT_W-1:0] y;

  // operand fields
  wire [UST_EXP_W-1:0] mul_a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] mul_b_exp = b[SIGN_BIT-1:EXP_LSB];
  wire mul_a_zero = (mul_a_exp == EXP_ZERO);
  wire mul_b_zero = (mul_b_exp == EXP_ZERO);
  wire mul_a_sat = (mul_a_exp == EXP_SAT);
  wire mul_b_sat = (mul_b_exp == EXP_SAT);
  wire [MANT_W-1:0] mul_a_mant = {1'b1, a[EXP_LSB-1:0]};
  wire [MANT_W-1:0] mul_b_mant = {1'b1, b[EXP_LSB-1:0]};
  wire [HALF_W-1:0] mul_a_high = mul_a_mant[MANT_W-1:HALF_W];
  wire [HALF_W-1:0] mul_a_low = mul_a_mant[HALF_W-1:0];
  wire [QUARTER_W-1:0] mul_b_part[0:3];
  wire signed [CALC_W-1:0] mul_exp_sum = $signed(
      {{PAD_W{1'b0}}, mul_a_exp}
  ) + $signed(
      {{PAD_W{1'b0}}, mul_b_exp}
  ) - BIAS;

  assign mul_b_part[0] = mul_b_mant[QUARTER_W-1:0];
  assign mul_b_part[1] = mul_b_mant[HALF_W-1:QUARTER_W];
  assign mul_b_part[2] = mul_b_mant[HALF_W+QUARTER_W-1:HALF_W];
  assign mul_b_part[3] = mul_b_mant[MANT_W-1:HALF_W+QUARTER_W];

  // stage 1: products of a half of a and a quarter of b
  reg [SUB_W-1:0] mul_high_sub_s1[0:3];
  reg [SUB_W-1:0] mul_low_sub_s1[0:3];
  reg mul_sign_s1;
  reg mul_zero_s1;
  reg mul_sat_s1;
  reg signed [CALC_W-1:0] mul_exp_s1;
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      mul_high_sub_s1[part] <= mul_a_high * mul_b_part[part];
      mul_low_sub_s1[part]  <= mul_a_low * mul_b_part[part];
    end
    mul_sign_s1 <= a[SIGN_BIT] ^ b[SIGN_BIT];
    mul_zero_s1 <= mul_a_zero | mul_b_zero;
    mul_sat_s1  <= mul_a_sat | mul_b_sat;
    mul_exp_s1  <= mul_exp_sum;
  end

  // stage 2: the outer partial products, and the sum of the two cross products
  function [PART_W-1:0] joined;
    input [SUB_W-1:0] upper;
    input [SUB_W-1:0] lower;
    begin
      joined = {upper, {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, lower};
    end
  endfunction

  wire [PART_W-1:0] mul_hl = joined(mul_high_sub_s1[1], mul_high_sub_s1[0]);
  wire [PART_W-1:0] mul_lh = joined(mul_low_sub_s1[3], mul_low_sub_s1[2]);

  reg [PART_W-1:0] mul_hh_s2;
  reg [PART_W:0] mul_cross_s2;
  reg [PART_W-1:0] mul_ll_s2;
  reg mul_sign_s2;
  reg mul_zero_s2;
  reg mul_sat_s2;
  reg signed [CALC_W-1:0] mul_exp_s2;

  always @(posedge clk) begin
    mul_hh_s2 <= joined(mul_high_sub_s1[3], mul_high_sub_s1[2]);
    mul_cross_s2 <= {1'b0, mul_hl} + {1'b0, mul_lh};
    mul_ll_s2 <= joined(mul_low_sub_s1[1], mul_low_sub_s1[0]);
    mul_sign_s2 <= mul_sign_s1;
    mul_zero_s2 <= mul_zero_s1;
    mul_sat_s2 <= mul_sat_s1;
    mul_exp_s2 <= mul_exp_s1;
  end

  // Stage 3: sum of partial products. The high half is added for both carries while the low
  // half settles, because a carry chain of the whole product misses the clock behind the
  // all-ones flag. The sum with a carry in is formed on operands widened by a set bit, to keep
  // synthesis from building it as an increment of the other sum.
  wire [PROD_W-1:0] mul_addend = {{(HALF_W - 1) {1'b0}}, mul_cross_s2, {HALF_W{1'b0}}};
  wire [PART_W:0] mul_low = {1'b0, mul_ll_s2} + {1'b0, mul_addend[PART_W-1:0]};
  wire [PART_W-1:0] mul_high0 = mul_hh_s2 + mul_addend[PROD_W-1:PART_W];
  // bit 0 of the widened sum is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PART_W:0] mul_high1 = {mul_hh_s2, 1'b1} + {mul_addend[PROD_W-1:PART_W], 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire mul_carry_low = mul_low[PART_W];
  wire [PART_W-1:0] mul_high = mul_carry_low ? mul_high1[PART_W:1] : mul_high0;

  // The low product bits are reduced to a sticky bit here, and the bits that both
  // mantissa alignments share to one all-ones flag for the rounding carry, formed for both
  // carries of the low half.
  wire mul_sticky_low = |mul_low[MANT_W-3:0];
  wire mul_ones_high0 = &mul_high0[PROD_W-PART_W-2:0];
  wire mul_ones_high1 = &mul_high1[PROD_W-PART_W-1:1];
  wire mul_ones_mid = mul_carry_low ? mul_ones_high1 : mul_ones_high0;

  // exponent ranges for an increment of 0, 1 or 2
  wire signed [CALC_W-1:0] mul_exp_inc[0:2];
  wire [2:0] mul_over;
  wire [2:0] mul_under;

  genvar inc;
  generate
    for (inc = 0; inc < 3; inc = inc + 1) begin : g_inc
      assign mul_exp_inc[inc] = mul_exp_s2 + inc;
      assign mul_over[inc] = mul_exp_inc[inc] > EXP_MAX;
      assign mul_under[inc] = mul_exp_inc[inc] < EXP_MIN;
    end
  endgenerate

  reg [PROD_W-1:MANT_W-2] mul_high_s3;
  reg mul_sticky_s3;
  reg mul_ones_s3;
  reg [OUT_EXP_W-1:0] mul_exp_base_s3;
  reg [2:0] mul_over_s3;
  reg [2:0] mul_under_s3;
  reg mul_sign_s3;
  reg mul_zero_s3;
  reg mul_sat_s3;

  always @(posedge clk) begin
    mul_high_s3 <= {mul_high, mul_low[PART_W-1:MANT_W-2]};
    mul_sticky_s3 <= mul_sticky_low;
    mul_ones_s3 <= mul_ones_mid;
    mul_exp_base_s3 <= mul_exp_s2[OUT_EXP_W-1:0];
    mul_over_s3 <= mul_over;
    mul_under_s3 <= mul_under;
    mul_sign_s3 <= mul_sign_s2;
    mul_zero_s3 <= mul_zero_s2;
    mul_sat_s3 <= mul_sat_s2;
  end

  // stage 4: normalize and round
  wire mul_top = mul_high_s3[PROD_W-1];
  wire [UST_WIDE_FRAC_W-1:0] mul_frac = mul_top ? mul_high_s3[PROD_W-2:MANT_W] :
      mul_high_s3[PROD_W-3:MANT_W-1];
  wire mul_guard = mul_top ? mul_high_s3[MANT_W-1] : mul_high_s3[MANT_W-2];
  wire mul_sticky = mul_sticky_s3 | (mul_top & mul_high_s3[MANT_W-2]);
  wire mul_round_up = mul_guard & (mul_sticky | mul_frac[0]);
  wire mul_carry = mul_round_up & mul_ones_s3 & (mul_top | mul_high_s3[MANT_W-1]);
  wire [UST_WIDE_FRAC_W-1:0] mul_frac_rnd = mul_frac + {{(UST_WIDE_FRAC_W - 1) {1'b0}}, mul_round_up};

  // the exponent rises by one for a top product bit and by one for a rounding carry
  wire [1:0] mul_inc = {1'b0, mul_top} + {1'b0, mul_carry};
  wire [OUT_EXP_W-1:0] mul_exp_rnd = mul_exp_base_s3 + {{(OUT_EXP_W - 2) {1'b0}}, mul_inc};
  wire mul_exp_over = mul_top ? (mul_carry ? mul_over_s3[2] : mul_over_s3[1]) :
      (mul_carry ? mul_over_s3[1] : mul_over_s3[0]);
  wire mul_exp_under = mul_top ? (mul_carry ? mul_under_s3[2] : mul_under_s3[1]) :
      (mul_carry ? mul_under_s3[1] : mul_under_s3[0]);

  reg [OUT_W-1:0] mul_y_s4;

  always @(posedge clk) begin
    if (mul_zero_s3) begin
      mul_y_s4 <= {OUT_W{1'b0}};
    end else if (mul_sat_s3 || mul_exp_over) begin
      mul_y_s4 <= {mul_sign_s3, OUT_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else if (mul_exp_under) begin
      mul_y_s4 <= {OUT_W{1'b0}};
    end else begin
      mul_y_s4 <= {mul_sign_s3, mul_exp_rnd, mul_frac_rnd};
    end
  end

  assign y = mul_y_s4;

endmodule
