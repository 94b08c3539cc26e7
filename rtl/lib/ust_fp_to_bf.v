module ust_fp_to_bf (
    a,
    exp,
    mant
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam CALC_W = UST_EXP_W + 3;
  localparam SHIFT_W = 5;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  // a x 2^(15 - exp) = 1.f x 2^scale, scale = E - 127 + 15 - exp
  localparam signed [CALC_W-1:0] SCALE_OFFSET = UST_EXP_BIAS - (UST_BF_MANT_W - 1);
  localparam signed [CALC_W-1:0] SCALE_SAT = UST_BF_MANT_W - 1;
  localparam signed [CALC_W-1:0] SCALE_MIN = -1;
  localparam [SHIFT_W-1:0] SHIFT_ONE = UST_WIDE_FRAC_W;
  localparam [UST_BF_MANT_W-1:0] BF_MAX = {1'b0, {(UST_BF_MANT_W - 1) {1'b1}}};
  localparam [UST_BF_MANT_W-1:0] BF_MIN = {1'b1, {(UST_BF_MANT_W - 1) {1'b0}}};

  input [UST_WIDE_W-1:0] a;
  input [UST_BF_EXP_W-1:0] exp;
  output reg [UST_BF_MANT_W-1:0] mant;

  wire conv_sign = a[SIGN_BIT];
  wire [UST_EXP_W-1:0] conv_a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [MANT_W-1:0] conv_a_mant = {1'b1, a[EXP_LSB-1:0]};
  wire signed [CALC_W-1:0] conv_scale = $signed(
      {3'b000, conv_a_exp}
  ) - SCALE_OFFSET - $signed(
      {{(CALC_W - UST_BF_EXP_W) {exp[UST_BF_EXP_W-1]}}, exp}
  );

  // right shift of the mantissa, 9 to 24 within the range that rounds to a finite result
  wire [SHIFT_W-1:0] conv_shift = SHIFT_ONE - conv_scale[SHIFT_W-1:0];
  wire [2*MANT_W-1:0] conv_wide = {conv_a_mant, {MANT_W{1'b0}}} >> conv_shift;
  wire [UST_BF_MANT_W:0] conv_int = conv_wide[MANT_W+UST_BF_MANT_W:MANT_W];
  wire conv_guard = conv_wide[MANT_W-1];
  wire conv_sticky = |conv_wide[MANT_W-2:0];
  wire conv_round_up = conv_guard & (conv_sticky | conv_int[0]);
  wire [UST_BF_MANT_W:0] conv_mag = conv_int + {{UST_BF_MANT_W{1'b0}}, conv_round_up};
  wire conv_over = conv_sign ? (conv_mag > {1'b0, BF_MIN}) : (conv_mag > {1'b0, BF_MAX});
  wire [UST_BF_MANT_W-1:0] conv_signed = conv_sign ? (~conv_mag[UST_BF_MANT_W-1:0] + 1'b1) :
      conv_mag[UST_BF_MANT_W-1:0];

  always @(*) begin
    if (conv_a_exp == EXP_ZERO || conv_scale < SCALE_MIN) begin
      mant = {UST_BF_MANT_W{1'b0}};
    end else if (conv_a_exp == EXP_SAT || conv_scale >= SCALE_SAT || conv_over) begin
      mant = conv_sign ? BF_MIN : BF_MAX;
    end else begin
      mant = conv_signed;
    end
  end

endmodule
