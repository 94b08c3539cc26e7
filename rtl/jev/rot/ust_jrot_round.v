module ust_jrot_round (
    clk,
    round_exp,
    round_neg,
    round_ones,
    round_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;
  localparam MAG_W = SUM_W - 1;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam LZC_W = 6;
  localparam CALC_W = 12;

  // A sum S at exponent E stands for S 2^(E - 300), so a leading one at bit L gives the biased
  // exponent L + E - 173.
  localparam signed [CALC_W-1:0] EXP_OFFSET = MAG_W - 1 - 173;
  localparam signed [CALC_W-1:0] EXP_MAX = 254;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;

  input clk;
  input [EXP_W-1:0] round_exp;
  input round_neg;
  input [MAG_W-1:0] round_ones;
  output [UST_WIDE_W-1:0] round_y;

  function [LZC_W-1:0] leading_zeros;
    input [MAG_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = MAG_W[LZC_W-1:0];
      found = 1'b0;
      for (i = MAG_W - 1; i >= 0; i = i - 1) begin
        if (value[i] && !found) begin
          leading_zeros = MAG_W[LZC_W-1:0] - 1 - i[LZC_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // stage 1: magnitude; a negative sum comes as its ones' complement, and one is added here
  wire [MAG_W-1:0] round_mag;

  ust_jrot_csadd #(
      .WIDTH(MAG_W)
  ) u_abs (
      .csadd_a(round_ones),
      .csadd_b({{(MAG_W - 1) {1'b0}}, round_neg}),
      .csadd_y(round_mag)
  );

  reg [MAG_W-1:0] round_mag_s1;
  reg round_sign_s1;
  reg signed [CALC_W-1:0] round_exp_s1;

  always @(posedge clk) begin
    round_mag_s1  <= round_mag;
    round_sign_s1 <= round_neg;
    round_exp_s1  <= $signed({{(CALC_W - EXP_W) {1'b0}}, round_exp}) + EXP_OFFSET;
  end

  // stage 2: leading zeros
  reg [MAG_W-1:0] round_mag_s2;
  reg [LZC_W-1:0] round_lzc_s2;
  reg round_zero_s2;
  reg round_sign_s2;
  reg signed [CALC_W-1:0] round_exp_s2;

  always @(posedge clk) begin
    round_mag_s2  <= round_mag_s1;
    round_lzc_s2  <= leading_zeros(round_mag_s1);
    round_zero_s2 <= (round_mag_s1 == {MAG_W{1'b0}});
    round_sign_s2 <= round_sign_s1;
    round_exp_s2  <= round_exp_s1;
  end

  // stage 3: normalize
  reg [MAG_W-1:0] round_norm_s3;
  reg round_zero_s3;
  reg round_sign_s3;
  reg signed [CALC_W-1:0] round_exp_s3;

  always @(posedge clk) begin
    round_norm_s3 <= round_mag_s2 << round_lzc_s2;
    round_zero_s3 <= round_zero_s2;
    round_sign_s3 <= round_sign_s2;
    round_exp_s3  <= round_exp_s2 - $signed({{(CALC_W - LZC_W) {1'b0}}, round_lzc_s2});
  end

  // stage 4: round to nearest even, flush and saturate
  wire [MANT_W-1:0] round_mant = round_norm_s3[MAG_W-1-:MANT_W];
  wire round_guard = round_norm_s3[MAG_W-1-MANT_W];
  wire round_sticky = |round_norm_s3[MAG_W-2-MANT_W:0];
  wire round_up = round_guard & (round_sticky | round_mant[0]);
  wire [MANT_W:0] round_mant_rnd = {1'b0, round_mant} + {{MANT_W{1'b0}}, round_up};
  wire signed [CALC_W-1:0] round_exp_rnd = round_exp_s3 + $signed(
      {{(CALC_W - 1) {1'b0}}, round_mant_rnd[MANT_W]}
  );

  reg [UST_WIDE_W-1:0] round_y_s4;

  always @(posedge clk) begin
    if (round_zero_s3 || round_exp_rnd < EXP_MIN) begin
      round_y_s4 <= {UST_WIDE_W{1'b0}};
    end else if (round_exp_rnd > EXP_MAX) begin
      round_y_s4 <= {round_sign_s3, UST_WIDE_SAT[UST_WIDE_W-2:0]};
    end else begin
      round_y_s4 <= {
        round_sign_s3, round_exp_rnd[UST_EXP_W-1:0], round_mant_rnd[UST_WIDE_FRAC_W-1:0]
      };
    end
  end

  assign round_y = round_y_s4;

endmodule
