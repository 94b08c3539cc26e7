module ust_jang_fix (
    clk,
    c,
    s,
    identity,
    unit_c,
    negate,
    c_out,
    s_out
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
  localparam PARTS = 3;
  localparam DEPTH = 5;
  localparam FIX_FRAC_W = 34;
  localparam NORM_W = FIX_FRAC_W + 5;
  localparam DELTA_W = 17;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = HALF_W + 1 + DELTA_W;
  localparam GUARD_W = 8;
  localparam DROP_W = FIX_FRAC_W + 1 - GUARD_W;
  localparam VALUE_W = MANT_W + GUARD_W + 1;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_HIGH = UST_EXP_BIAS;
  localparam [SHIFT_W-1:0] SHIFT_OUT = 63;
  localparam signed [CALC_W-1:0] SHIFT_BASE = 2 * (UST_EXP_BIAS + UST_WIDE_FRAC_W) - FIX_FRAC_W;
  localparam signed [NORM_W-DELTA_W:0] ONE_HIGH = 1 <<< (FIX_FRAC_W - DELTA_W);

  input clk;
  input [UST_WIDE_W-1:0] c;
  input [UST_CWIDE_W-1:0] s;
  input identity;
  input unit_c;
  input negate;
  output [UST_WIDE_W-1:0] c_out;
  output [UST_CWIDE_W-1:0] s_out;

  // parts in the order c, Re s, Im s
  wire [UST_WIDE_W-1:0] fx_in[0:PARTS-1];
  assign fx_in[0] = c;
  assign fx_in[1] = s[UST_WIDE_W-1:0];
  assign fx_in[2] = s[UST_CWIDE_W-1:UST_WIDE_W];

  wire [PROD_W-1:0] fx_square[0:PARTS-1];
  reg [UST_WIDE_W-1:0] fx_value_pipe[0:PARTS-1][0:DEPTH-1];
  reg [UST_WIDE_W-1:0] fx_out_s6[0:PARTS-1];
  reg [DEPTH-1:0] fx_identity_pipe;
  reg [DEPTH-1:0] fx_unit_pipe;
  reg [DEPTH-1:0] fx_negate_pipe;
  reg fx_wild_s1;
  reg fx_wild_s2;
  reg fx_in_range_s3;
  reg fx_in_range_s4;
  reg fx_in_range_s5;
  reg signed [DELTA_W-1:0] fx_delta_s3;

  // a part at or above 2 cannot come from a rotation, and is passed on uncorrected
  wire fx_wild = (fx_in[0][SIGN_BIT-1:EXP_LSB] > EXP_HIGH) |
      (fx_in[1][SIGN_BIT-1:EXP_LSB] > EXP_HIGH) | (fx_in[2][SIGN_BIT-1:EXP_LSB] > EXP_HIGH);

  always @(posedge clk) begin
    fx_identity_pipe <= {fx_identity_pipe[DEPTH-2:0], identity};
    fx_unit_pipe <= {fx_unit_pipe[DEPTH-2:0], unit_c};
    fx_negate_pipe <= {fx_negate_pipe[DEPTH-2:0], negate};
    fx_wild_s1 <= fx_wild;
    fx_wild_s2 <= fx_wild_s1;
  end

  // stage 3: delta = c^2 + |s|^2 - 1 in fixed point, 2^-34 at the lsb. Only its low 17 bits
  // are kept; the bits above them come from a separate sum of the high parts of the squares,
  // so that neither add is long. delta lies in [-2^16, 2^16) exactly when the high part plus
  // the carry of the low sum is 0 (bit 16 clear) or -1 (bit 16 set). Outside that range, 2^-18
  // and more, the correction is not applied.
  localparam HIGH_W = NORM_W - DELTA_W + 1;

  wire [DELTA_W+1:0] fx_low = {2'b00, fx_square[0][DELTA_W-1:0]} +
      {2'b00, fx_square[1][DELTA_W-1:0]} + {2'b00, fx_square[2][DELTA_W-1:0]};
  wire signed [HIGH_W-1:0] fx_upper = $signed(
      {1'b0, fx_square[0][NORM_W-2:DELTA_W]}
  ) + $signed(
      {1'b0, fx_square[1][NORM_W-2:DELTA_W]}
  ) + $signed(
      {1'b0, fx_square[2][NORM_W-2:DELTA_W]}
  ) - ONE_HIGH;
  wire [1:0] fx_carry = fx_low[DELTA_W+1:DELTA_W];
  wire fx_upper_is0 = (fx_upper == 0);
  wire fx_upper_is1 = (fx_upper == -1);
  wire fx_upper_is2 = (fx_upper == -2);
  wire fx_upper_is3 = (fx_upper == -3);
  wire fx_delta_top = fx_low[DELTA_W-1];
  wire fx_in_range = !fx_wild_s2 && (fx_delta_top ?
      ((fx_carry == 2'd0 && fx_upper_is1) || (fx_carry == 2'd1 && fx_upper_is2) ||
       (fx_carry == 2'd2 && fx_upper_is3)) :
      ((fx_carry == 2'd0 && fx_upper_is0) || (fx_carry == 2'd1 && fx_upper_is1) ||
       (fx_carry == 2'd2 && fx_upper_is2)));

  always @(posedge clk) begin
    fx_delta_s3 <= fx_low[DELTA_W-1:0];
    fx_in_range_s3 <= fx_in_range;
    fx_in_range_s4 <= fx_in_range_s3;
    fx_in_range_s5 <= fx_in_range_s4;
  end

  genvar g;
  genvar g_step;
  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_part
      wire [UST_EXP_W-1:0] fx_exp = fx_in[g][SIGN_BIT-1:EXP_LSB];
      wire [MANT_W-1:0] fx_mant = {1'b1, fx_in[g][EXP_LSB-1:0]};

      // stages 1 and 2: the square; v^2 = m^2 2^(2E - 300), so its fixed-point value is
      // m^2 >> (266 - 2E)
      wire signed [CALC_W-1:0] fx_shift = SHIFT_BASE - $signed({1'b0, fx_exp, 1'b0});
      // a zero part is shifted out of the sum rather than masked ahead of the multiplier
      wire [SHIFT_W-1:0] fx_shift_used = (fx_exp == EXP_ZERO || fx_shift > $signed(
          {4'd0, SHIFT_OUT}
      )) ? SHIFT_OUT : fx_shift[SHIFT_W-1:0];

      ust_jang_mant_mul u_square (
          .clk  (clk),
          .a    (fx_mant),
          .b    (fx_mant),
          .shift(fx_shift_used),
          .p    (fx_square[g])
      );

      integer stage;

      always @(posedge clk) begin
        fx_value_pipe[g][0] <= fx_in[g];
        for (stage = 1; stage < DEPTH; stage = stage + 1) begin
          fx_value_pipe[g][stage] <= fx_value_pipe[g][stage-1];
        end
      end

      // stage 4: m delta in two halves of m
      wire [UST_WIDE_FRAC_W-1:0] fx_value_s3 = fx_value_pipe[g][2][EXP_LSB-1:0];
      reg signed [PART_W-1:0] fx_part_hi_s4;
      reg signed [PART_W-1:0] fx_part_lo_s4;

      always @(posedge clk) begin
        fx_part_hi_s4 <= $signed({2'b01, fx_value_s3[EXP_LSB-1:HALF_W]}) * fx_delta_s3;
        fx_part_lo_s4 <= $signed({1'b0, fx_value_s3[HALF_W-1:0]}) * fx_delta_s3;
      end

      // stage 5: m (1 - delta / 2) with eight guard bits. Each half of m delta / 2 is floored to
      // the guard bits, which leaves the result about one guard bit high, so one is taken off to
      // keep the mean of c^2 + |s|^2 - 1 at zero.
      wire [UST_WIDE_FRAC_W-1:0] fx_value_s4 = fx_value_pipe[g][3][EXP_LSB-1:0];
      wire signed [VALUE_W-1:0] fx_hi_wide = {
        {(VALUE_W - PART_W) {fx_part_hi_s4[PART_W-1]}}, fx_part_hi_s4
      };
      wire signed [VALUE_W-1:0] fx_lo_wide = {
        {(VALUE_W - PART_W) {fx_part_lo_s4[PART_W-1]}}, fx_part_lo_s4
      };
      wire signed [VALUE_W-1:0] fx_corr_hi = fx_hi_wide >>> (DROP_W - HALF_W);
      wire signed [VALUE_W-1:0] fx_corr_lo = fx_lo_wide >>> DROP_W;
      reg [VALUE_W-1:0] fx_value_s5;

      always @(posedge clk) begin
        fx_value_s5 <= {2'b01, fx_value_s4, {GUARD_W{1'b0}}} - fx_corr_hi - fx_corr_lo - 1'b1;
      end

      // The four exponents that normalizing and rounding can give (one less up to two more) are
      // formed here with their zero tests, which keeps adds out of stage 6.
      wire [UST_EXP_W-1:0] fx_exp_s4 = fx_value_pipe[g][3][SIGN_BIT-1:EXP_LSB];
      wire [CALC_W-1:0] fx_exp_try[0:3];
      reg [CALC_W-1:0] fx_exp_step_s5[0:3];
      reg [3:0] fx_exp_zero_s5;
      reg [3:0] fx_exp_field_zero_s5;
      integer step;

      for (g_step = 0; g_step < 4; g_step = g_step + 1) begin : g_exp
        localparam [CALC_W-1:0] OFFSET = g_step - 1;
        assign fx_exp_try[g_step] = {2'b00, fx_exp_s4} + OFFSET;
      end

      always @(posedge clk) begin
        for (step = 0; step < 4; step = step + 1) begin
          fx_exp_step_s5[step] <= fx_exp_try[step];
          fx_exp_zero_s5[step] <= (fx_exp_try[step] == 0);
          fx_exp_field_zero_s5[step] <= (fx_exp_try[step][UST_EXP_W-1:0] == EXP_ZERO);
        end
      end

      // stage 6: normalize and round, then the rotation's own rules
      wire [UST_WIDE_W-1:0] fx_value_in = fx_value_pipe[g][4];
      wire [UST_EXP_W-1:0] fx_exp_in = fx_value_in[SIGN_BIT-1:EXP_LSB];
      wire fx_high = fx_value_s5[VALUE_W-1];
      wire fx_mid = fx_value_s5[VALUE_W-2];
      wire [MANT_W-1:0] fx_mant5 = fx_high ? fx_value_s5[VALUE_W-1:GUARD_W+1] :
          fx_mid ? fx_value_s5[VALUE_W-2:GUARD_W] : fx_value_s5[VALUE_W-3:GUARD_W-1];
      wire fx_guard = fx_high ? fx_value_s5[GUARD_W] :
          fx_mid ? fx_value_s5[GUARD_W-1] : fx_value_s5[GUARD_W-2];
      wire fx_sticky = fx_high ? |fx_value_s5[GUARD_W-1:0] :
          fx_mid ? |fx_value_s5[GUARD_W-2:0] : |fx_value_s5[GUARD_W-3:0];
      wire [MANT_W:0] fx_mant_rnd = {1'b0, fx_mant5} +
          {{MANT_W{1'b0}}, fx_guard & (fx_sticky | fx_mant5[0])};
      wire fx_round_carry = fx_mant_rnd[MANT_W];
      wire [1:0] fx_step = fx_high ? {1'b1, fx_round_carry} :
          fx_mid ? {fx_round_carry, !fx_round_carry} : {1'b0, fx_round_carry};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CALC_W-1:0] fx_exp_new = fx_exp_step_s5[fx_step];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [UST_WIDE_W-1:0] fx_fixed = fx_exp_zero_s5[fx_step] ? UST_WIDE_ZERO :
          {fx_value_in[SIGN_BIT], fx_exp_new[UST_EXP_W-1:0], fx_mant_rnd[UST_WIDE_FRAC_W-1:0]};
      wire fx_in_zero = (fx_exp_in == EXP_ZERO);
      wire [UST_WIDE_W-1:0] fx_word = fx_in_zero ? UST_WIDE_ZERO :
          fx_in_range_s5 ? fx_fixed : fx_value_in;
      wire fx_word_zero = fx_in_zero || (fx_in_range_s5 && fx_exp_field_zero_s5[fx_step]);
      wire fx_flip = (g != 0) && fx_negate_pipe[DEPTH-1] && !fx_word_zero;

      always @(posedge clk) begin
        if (g == 0 && (fx_identity_pipe[DEPTH-1] || fx_unit_pipe[DEPTH-1])) begin
          fx_out_s6[g] <= UST_WIDE_ONE;
        end else if (g != 0 && fx_identity_pipe[DEPTH-1]) begin
          fx_out_s6[g] <= UST_WIDE_ZERO;
        end else begin
          fx_out_s6[g] <= {fx_word[SIGN_BIT] ^ fx_flip, fx_word[SIGN_BIT-1:0]};
        end
      end
    end
  endgenerate

  assign c_out = fx_out_s6[0];
  assign s_out = {fx_out_s6[2], fx_out_s6[1]};

endmodule
