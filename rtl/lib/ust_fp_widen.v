module ust_fp_widen (
    a,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_FP24_W - 1;
  localparam EXP_LSB = UST_FP24_FRAC_W;
  localparam PAD_W = UST_WIDE_FRAC_W - UST_FP24_FRAC_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;

  input [UST_FP24_W-1:0] a;
  output reg [UST_WIDE_W-1:0] y;

  wire [UST_EXP_W-1:0] widen_exp = a[SIGN_BIT-1:EXP_LSB];

  always @(*) begin
    if (widen_exp == EXP_ZERO) begin
      y = UST_WIDE_ZERO;
    end else if (widen_exp == EXP_SAT) begin
      y = {a[SIGN_BIT], EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else begin
      y = {a, {PAD_W{1'b0}}};
    end
  end

endmodule
