module ust_bf_to_fp (
    mant,
    exp,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LZC_W = 5;
  localparam CALC_W = UST_EXP_W + 2;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;
  localparam [LZC_W-1:0] LZC_ALL = UST_BF_MANT_W;
  localparam [LZC_W-1:0] LZC_TOP = UST_BF_MANT_W - 1;

  input [UST_BF_MANT_W-1:0] mant;
  input [UST_BF_EXP_W-1:0] exp;
  output reg [UST_FP24_W-1:0] y;

  // leading zeros of the magnitude, UST_BF_MANT_W when it is zero
  function [LZC_W-1:0] leading_zeros;
    input [UST_BF_MANT_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = LZC_ALL;
      found = 1'b0;
      for (i = UST_BF_MANT_W - 1; i >= 0; i = i - 1) begin
        if (value[i] && !found) begin
          leading_zeros = LZC_TOP - i[LZC_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // -32768 gives a magnitude of 16'h8000, which is still exact
  wire conv_sign = mant[UST_BF_MANT_W-1];
  wire [UST_BF_MANT_W-1:0] conv_mag = conv_sign ? (~mant + 1'b1) : mant;
  wire [LZC_W-1:0] conv_lzc = leading_zeros(conv_mag);
  // the leading one of the shifted magnitude is implied in the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_BF_MANT_W-1:0] conv_norm = conv_mag << conv_lzc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CALC_W-1:0] conv_exp = BIAS + $signed(
      {{(CALC_W - UST_BF_EXP_W) {exp[UST_BF_EXP_W-1]}}, exp}
  ) - $signed(
      {{(CALC_W - LZC_W) {1'b0}}, conv_lzc}
  );

  always @(*) begin
    if (conv_lzc == LZC_ALL || conv_exp < EXP_MIN) begin
      y = {UST_FP24_W{1'b0}};
    end else begin
      y = {conv_sign, conv_exp[UST_EXP_W-1:0], conv_norm[UST_BF_MANT_W-2:0]};
    end
  end

endmodule
