module ust_jang_onep (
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
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam PROD_W = 2 * MANT_W;
  localparam SHIFT_W = 6;
  localparam CALC_W = UST_EXP_W + 2;
  localparam FIX_FRAC_W = 30;
  localparam FIX_W = FIX_FRAC_W + 2;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_ONE = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] BIAS2 = 2 * UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] SHIFT_BASE = PROD_W - 2 - FIX_FRAC_W;
  localparam signed [CALC_W-1:0] SHIFT_MAX = 63;

  input clk;
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_WIDE_W-1:0] a;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_WIDE_W-1:0] b;
  output [UST_WIDE_W-1:0] y;

  // operand fields; the sign of a is ignored
  wire [UST_EXP_W-1:0] op_a_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] op_b_exp = b[SIGN_BIT-1:EXP_LSB];
  wire op_zero = (op_a_exp == EXP_ZERO) | (op_b_exp == EXP_ZERO) | b[SIGN_BIT];

  // a b = P 2^(ea + eb - 46) with P the mantissa product, so the fixed-point x with 2^-30 at
  // the lsb is P >> (16 - ea - eb)
  wire signed [CALC_W-1:0] op_exp_sum = $signed(
      {2'b00, op_a_exp}
  ) + $signed(
      {2'b00, op_b_exp}
  ) - BIAS2;
  wire signed [CALC_W-1:0] op_shift = SHIFT_BASE - op_exp_sum;
  wire op_big = (op_shift < 0);

  // stages 1 and 2: partial products, which take two cycles because b comes straight from the
  // register of a reciprocal square root that drives two more multipliers
  wire [PROD_W-1:0] op_prod;

  ust_jang_mant_mul #(
      .SPLIT(1)
  ) u_mul (
      .clk(clk),
      .a({1'b1, a[EXP_LSB-1:0]}),
      .b({1'b1, b[EXP_LSB-1:0]}),
      .shift(6'd0),
      .p(op_prod)
  );

  reg [SHIFT_W-1:0] op_shift_s1;
  reg op_zero_s1;
  reg op_big_s1;

  always @(posedge clk) begin
    op_shift_s1 <= (op_shift > SHIFT_MAX || op_big) ? SHIFT_MAX[SHIFT_W-1:0] :
        op_shift[SHIFT_W-1:0];
    op_zero_s1 <= op_zero;
    op_big_s1 <= op_big;
  end

  reg [SHIFT_W-1:0] op_shift_s2;
  reg op_zero_s2;
  reg op_big_s2;

  always @(posedge clk) begin
    op_shift_s2 <= op_shift_s1;
    op_zero_s2  <= op_zero_s1;
    op_big_s2   <= op_big_s1;
  end

  // stage 3: product
  reg [SHIFT_W-1:0] op_shift_s3;
  reg op_zero_s3;
  reg op_big_s3;

  always @(posedge clk) begin
    op_shift_s3 <= op_shift_s2;
    op_zero_s3  <= op_zero_s2;
    op_big_s3   <= op_big_s2;
  end

  // stage 4: 1 + x and round; x stays below 2 for every rotation, so a larger product is
  // clamped only to keep the result defined
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] op_shifted = op_prod >> op_shift_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FIX_W-1:0] op_x = op_zero_s3 ? {FIX_W{1'b0}} :
      (op_big_s3 || op_shifted[PROD_W-1:FIX_W-1] != 0) ? {1'b0, {(FIX_W - 1) {1'b1}}} :
      op_shifted[FIX_W-1:0];
  wire [FIX_W-1:0] op_sum = op_x + {2'b01, {FIX_FRAC_W{1'b0}}};
  wire op_two = op_sum[FIX_W-1];
  wire [MANT_W-1:0] op_mant = op_two ? op_sum[FIX_W-1:FIX_W-MANT_W] :
      op_sum[FIX_W-2:FIX_W-1-MANT_W];
  wire op_guard = op_two ? op_sum[FIX_W-1-MANT_W] : op_sum[FIX_W-2-MANT_W];
  wire op_sticky = op_two ? |op_sum[FIX_W-2-MANT_W:0] : |op_sum[FIX_W-3-MANT_W:0];
  wire op_round_up = op_guard & (op_sticky | op_mant[0]);
  wire [MANT_W:0] op_mant_rnd = {1'b0, op_mant} + {{MANT_W{1'b0}}, op_round_up};
  wire [UST_EXP_W-1:0] op_exp_rnd = EXP_ONE + {{(UST_EXP_W - 1) {1'b0}}, op_two} +
      {{(UST_EXP_W - 1) {1'b0}}, op_mant_rnd[MANT_W]};

  reg [UST_WIDE_W-1:0] op_y_s4;

  always @(posedge clk) begin
    op_y_s4 <= {1'b0, op_exp_rnd, op_mant_rnd[UST_WIDE_FRAC_W-1:0]};
  end

  assign y = op_y_s4;

endmodule
