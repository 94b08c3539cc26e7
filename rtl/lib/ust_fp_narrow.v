module ust_fp_narrow (
    a,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam DROP_W = UST_WIDE_FRAC_W - UST_FP24_FRAC_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;

  input [UST_WIDE_W-1:0] a;
  output reg [UST_FP24_W-1:0] y;

  wire narrow_sign = a[SIGN_BIT];
  wire [UST_EXP_W-1:0] narrow_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_FP24_FRAC_W-1:0] narrow_frac = a[EXP_LSB-1:DROP_W];
  wire narrow_guard = a[DROP_W-1];
  wire narrow_sticky = |a[DROP_W-2:0];
  wire narrow_round_up = narrow_guard & (narrow_sticky | narrow_frac[0]);

  // a carry out of the fraction steps the exponent, which is how 254 overflows to 255
  wire [UST_EXP_W+UST_FP24_FRAC_W-1:0] narrow_rnd = {narrow_exp, narrow_frac} +
      {{(UST_EXP_W + UST_FP24_FRAC_W - 1) {1'b0}}, narrow_round_up};

  always @(*) begin
    if (narrow_exp == EXP_ZERO) begin
      y = {UST_FP24_W{1'b0}};
    end else if (narrow_exp == EXP_SAT || narrow_rnd[UST_EXP_W+UST_FP24_FRAC_W-1:UST_FP24_FRAC_W] == EXP_SAT) begin
      y = {narrow_sign, EXP_SAT, {UST_FP24_FRAC_W{1'b0}}};
    end else begin
      y = {narrow_sign, narrow_rnd};
    end
  end

endmodule
