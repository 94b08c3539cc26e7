module ust_jdma_from_bf (
    clk,
    mant,
    exp,
    sign,
    y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The conversion of the shared library (block-floating part to fp24), cut into two stages after
  // the normalizing shift. The exponent is taken in the second stage, so the result is the
  // library's for the mantissa of one cycle and the exponent of the next.
  localparam LZC_W = 4;
  localparam FRAC_W = UST_BF_MANT_W - 1;
  localparam CALC_W = UST_EXP_W + 2;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;

  input clk;
  input [UST_BF_MANT_W-1:0] mant;
  input [UST_BF_EXP_W-1:0] exp;
  output sign;
  output reg [UST_FP24_W-1:0] y;

  // leading zeros of a nonzero magnitude by a tree of pairs
  function [LZC_W-1:0] leading_zeros;
    input [UST_BF_MANT_W-1:0] value;
    integer level;
    integer group;
    reg [UST_BF_MANT_W-1:0] valid;
    reg [UST_BF_MANT_W*LZC_W-1:0] count;
    reg [UST_BF_MANT_W-1:0] next_valid;
    reg [UST_BF_MANT_W*LZC_W-1:0] next_count;
    begin
      for (group = 0; group < UST_BF_MANT_W; group = group + 1) begin
        valid[group] = value[UST_BF_MANT_W-1-group];
      end
      count = {(UST_BF_MANT_W * LZC_W) {1'b0}};
      for (level = 1; level <= LZC_W; level = level + 1) begin
        next_valid = {UST_BF_MANT_W{1'b0}};
        next_count = {(UST_BF_MANT_W * LZC_W) {1'b0}};
        for (group = 0; group < (UST_BF_MANT_W >> level); group = group + 1) begin
          next_valid[group] = valid[2*group] | valid[2*group+1];
          next_count[group*LZC_W+:LZC_W] = valid[2*group] ? count[2*group*LZC_W+:LZC_W] :
              (count[(2*group+1)*LZC_W+:LZC_W] | (1 << (level - 1)));
        end
        valid = next_valid;
        count = next_count;
      end
      leading_zeros = count[LZC_W-1:0];
    end
  endfunction

  // stage 1: magnitude, count and shift
  wire conv_sign = mant[UST_BF_MANT_W-1];
  wire [UST_BF_MANT_W-1:0] conv_mag = conv_sign ? (~mant + 1'b1) : mant;
  wire [LZC_W-1:0] conv_lzc = leading_zeros(conv_mag);
  // the leading one of the shifted magnitude is implied in the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_BF_MANT_W-1:0] conv_norm = conv_mag << conv_lzc;
  /* verilator lint_on UNUSEDSIGNAL */

  reg conv_sign_s1;
  reg conv_zero_s1;
  reg [LZC_W-1:0] conv_lzc_s1;
  reg [FRAC_W-1:0] conv_frac_s1;

  always @(posedge clk) begin
    conv_sign_s1 <= conv_sign;
    conv_zero_s1 <= (mant == {UST_BF_MANT_W{1'b0}});
    conv_lzc_s1  <= conv_lzc;
    conv_frac_s1 <= conv_norm[FRAC_W-1:0];
  end

  assign sign = conv_sign_s1;

  // stage 2: biased exponent and flush
  wire signed [CALC_W-1:0] conv_base = BIAS + $signed(
      {{(CALC_W - UST_BF_EXP_W) {exp[UST_BF_EXP_W-1]}}, exp}
  );
  wire signed [CALC_W-1:0] conv_exp = conv_base - $signed({{(CALC_W - LZC_W) {1'b0}}, conv_lzc_s1});

  always @(*) begin
    if (conv_zero_s1 || conv_exp < EXP_MIN) begin
      y = {UST_FP24_W{1'b0}};
    end else begin
      y = {conv_sign_s1, conv_exp[UST_EXP_W-1:0], conv_frac_s1};
    end
  end

endmodule
