module ust_jrot_comb (
    clk,
    comb_a_exp,
    comb_a_sum,
    comb_b_exp,
    comb_b_sum,
    comb_exp,
    comb_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;

  input clk;
  input [EXP_W-1:0] comb_a_exp;
  input signed [SUM_W-1:0] comb_a_sum;
  input [EXP_W-1:0] comb_b_exp;
  input signed [SUM_W-1:0] comb_b_sum;
  output [EXP_W-1:0] comb_exp;
  output signed [SUM_W-1:0] comb_sum;

  // A zero partial sum takes no part in the alignment, because its exponent may be far above
  // the other partial and would otherwise shift that one away.
  wire [EXP_W-1:0] comb_a_eff = (comb_a_sum == {SUM_W{1'b0}}) ? {EXP_W{1'b0}} : comb_a_exp;
  wire [EXP_W-1:0] comb_b_eff = (comb_b_sum == {SUM_W{1'b0}}) ? {EXP_W{1'b0}} : comb_b_exp;
  wire comb_a_big = (comb_a_eff >= comb_b_eff);

  // stage 1: order by exponent
  reg [EXP_W-1:0] comb_exp_s1;
  reg [EXP_W-1:0] comb_shift_s1;
  reg signed [SUM_W-1:0] comb_big_s1;
  reg signed [SUM_W-1:0] comb_small_s1;

  always @(posedge clk) begin
    comb_exp_s1 <= comb_a_big ? comb_a_eff : comb_b_eff;
    comb_shift_s1 <= comb_a_big ? comb_a_eff - comb_b_eff : comb_b_eff - comb_a_eff;
    comb_big_s1 <= comb_a_big ? comb_a_sum : comb_b_sum;
    comb_small_s1 <= comb_a_big ? comb_b_sum : comb_a_sum;
  end

  // stage 2: shift the smaller partial, rounding towards minus infinity, and add
  reg [EXP_W-1:0] comb_exp_s2;
  reg signed [SUM_W-1:0] comb_sum_s2;

  always @(posedge clk) begin
    comb_exp_s2 <= comb_exp_s1;
    comb_sum_s2 <= comb_big_s1 + (comb_small_s1 >>> comb_shift_s1);
  end

  assign comb_exp = comb_exp_s2;
  assign comb_sum = comb_sum_s2;

endmodule
