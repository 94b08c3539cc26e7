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

  input [UST_BF_MANT_W-1:0] mant;
  input [UST_BF_EXP_W-1:0] exp;
  output reg [UST_FP24_W-1:0] y;

  // Leading zeros of a nonzero magnitude by a tree of pairs, each giving a valid bit and a
  // count, so that the count does not wait on a chain from the top bit. A zero magnitude is
  // caught apart, from the mantissa.
  function [LZC_W-2:0] leading_zeros;
    input [UST_BF_MANT_W-1:0] value;
    integer level;
    integer group;
    reg [UST_BF_MANT_W-1:0] valid;
    reg [UST_BF_MANT_W*(LZC_W-1)-1:0] count;
    reg [UST_BF_MANT_W-1:0] next_valid;
    reg [UST_BF_MANT_W*(LZC_W-1)-1:0] next_count;
    begin
      for (group = 0; group < UST_BF_MANT_W; group = group + 1) begin
        valid[group] = value[UST_BF_MANT_W-1-group];
      end
      count = {(UST_BF_MANT_W * (LZC_W - 1)) {1'b0}};
      for (level = 1; level < LZC_W; level = level + 1) begin
        next_valid = {UST_BF_MANT_W{1'b0}};
        next_count = {(UST_BF_MANT_W * (LZC_W - 1)) {1'b0}};
        for (group = 0; group < (UST_BF_MANT_W >> level); group = group + 1) begin
          next_valid[group] = valid[2*group] | valid[2*group+1];
          next_count[group*(LZC_W-1)+:(LZC_W-1)] = valid[2*group] ?
              count[2*group*(LZC_W-1)+:(LZC_W-1)] :
              (count[(2*group+1)*(LZC_W-1)+:(LZC_W-1)] | (1 << (level - 1)));
        end
        valid = next_valid;
        count = next_count;
      end
      leading_zeros = count[LZC_W-2:0];
    end
  endfunction

  // -32768 gives a magnitude of 16'h8000, which is still exact
  wire conv_sign = mant[UST_BF_MANT_W-1];
  wire [UST_BF_MANT_W-1:0] conv_mag = conv_sign ? (~mant + 1'b1) : mant;
  wire conv_zero = (mant == {UST_BF_MANT_W{1'b0}});
  wire [LZC_W-1:0] conv_lzc = {1'b0, leading_zeros(conv_mag)};
  // the leading one of the shifted magnitude is implied in the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_BF_MANT_W-1:0] conv_norm = conv_mag << conv_lzc;
  /* verilator lint_on UNUSEDSIGNAL */
  // the biased exponent is formed beside the count, which only subtracts at the end
  wire signed [CALC_W-1:0] conv_base = BIAS + $signed(
      {{(CALC_W - UST_BF_EXP_W) {exp[UST_BF_EXP_W-1]}}, exp}
  );
  wire signed [CALC_W-1:0] conv_exp = conv_base - $signed({{(CALC_W - LZC_W) {1'b0}}, conv_lzc});

  always @(*) begin
    if (conv_zero || conv_exp < EXP_MIN) begin
      y = {UST_FP24_W{1'b0}};
    end else begin
      y = {conv_sign, conv_exp[UST_EXP_W-1:0], conv_norm[UST_BF_MANT_W-2:0]};
    end
  end

endmodule
