module ust_jdma_conv (
    clk,
    a,
    exp,
    mant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The conversion of the shared library (wide to block-floating by a given exponent), cut into
  // two stages after the mantissa shift. The result is the library's, one cycle later.
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam CALC_W = UST_EXP_W + 3;
  localparam SHIFT_W = 5;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam signed [CALC_W-1:0] SCALE_OFFSET = UST_EXP_BIAS - (UST_BF_MANT_W - 1);
  localparam signed [CALC_W-1:0] SCALE_SAT = UST_BF_MANT_W - 1;
  localparam signed [CALC_W-1:0] SCALE_MIN = -1;
  localparam [SHIFT_W-1:0] SHIFT_ONE = UST_WIDE_FRAC_W;
  localparam [UST_BF_MANT_W-1:0] BF_MAX = {1'b0, {(UST_BF_MANT_W - 1) {1'b1}}};
  localparam [UST_BF_MANT_W-1:0] BF_MIN = {1'b1, {(UST_BF_MANT_W - 1) {1'b0}}};

  input clk;
  input [UST_WIDE_W-1:0] a;
  input [UST_BF_EXP_W-1:0] exp;
  output reg [UST_BF_MANT_W-1:0] mant;

  // stage 1: scale and shift
  wire [UST_EXP_W-1:0] conv_a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [MANT_W-1:0] conv_a_mant = {1'b1, a[EXP_LSB-1:0]};
  wire signed [CALC_W-1:0] conv_scale = $signed(
      {3'b000, conv_a_exp}
  ) - SCALE_OFFSET - $signed(
      {{(CALC_W - UST_BF_EXP_W) {exp[UST_BF_EXP_W-1]}}, exp}
  );
  wire [SHIFT_W-1:0] conv_shift = SHIFT_ONE - conv_scale[SHIFT_W-1:0];
  wire [2*MANT_W-1:0] conv_wide = {conv_a_mant, {MANT_W{1'b0}}} >> conv_shift;

  reg [UST_BF_MANT_W:0] conv_int_s1;
  reg conv_guard_s1;
  reg conv_sticky_s1;
  reg conv_sign_s1;
  reg conv_zero_s1;
  reg conv_sat_s1;

  always @(posedge clk) begin
    conv_int_s1 <= conv_wide[MANT_W+UST_BF_MANT_W:MANT_W];
    conv_guard_s1 <= conv_wide[MANT_W-1];
    conv_sticky_s1 <= |conv_wide[MANT_W-2:0];
    conv_sign_s1 <= a[SIGN_BIT];
    conv_zero_s1 <= (conv_a_exp == EXP_ZERO) || (conv_scale < SCALE_MIN);
    conv_sat_s1 <= (conv_a_exp == EXP_SAT) || (conv_scale >= SCALE_SAT);
  end

  // stage 2: round, saturate and sign
  wire conv_round_up = conv_guard_s1 & (conv_sticky_s1 | conv_int_s1[0]);
  wire [UST_BF_MANT_W:0] conv_mag = conv_int_s1 + {{UST_BF_MANT_W{1'b0}}, conv_round_up};
  wire conv_over = conv_sign_s1 ? (conv_mag > {1'b0, BF_MIN}) : (conv_mag > {1'b0, BF_MAX});
  wire [UST_BF_MANT_W-1:0] conv_signed = conv_sign_s1 ? (~conv_mag[UST_BF_MANT_W-1:0] + 1'b1) :
      conv_mag[UST_BF_MANT_W-1:0];

  always @(*) begin
    if (conv_zero_s1) begin
      mant = {UST_BF_MANT_W{1'b0}};
    end else if (conv_sat_s1 || conv_over) begin
      mant = conv_sign_s1 ? BF_MIN : BF_MAX;
    end else begin
      mant = conv_signed;
    end
  end

endmodule
