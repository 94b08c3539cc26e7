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
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_MAX = {SHIFT_W{1'b1}};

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

  // a shift past the sum's width leaves only sign bits, so the amount saturates at six bits
  wire [EXP_W-1:0] comb_diff = comb_a_big ? comb_a_eff - comb_b_eff : comb_b_eff - comb_a_eff;
  wire comb_far = (comb_diff > {{(EXP_W - SHIFT_W) {1'b0}}, SHIFT_MAX});

  // stage 1: order by exponent
  reg [EXP_W-1:0] comb_exp_s1;
  reg [SHIFT_W-1:0] comb_shift_s1;
  reg signed [SUM_W-1:0] comb_big_s1;
  reg signed [SUM_W-1:0] comb_small_s1;

  always @(posedge clk) begin
    comb_exp_s1   <= comb_a_big ? comb_a_eff : comb_b_eff;
    comb_shift_s1 <= comb_far ? SHIFT_MAX : comb_diff[SHIFT_W-1:0];
    comb_big_s1   <= comb_a_big ? comb_a_sum : comb_b_sum;
    comb_small_s1 <= comb_a_big ? comb_b_sum : comb_a_sum;
  end

  // stage 2: shift the smaller partial, rounding towards minus infinity
  reg [EXP_W-1:0] comb_exp_s2;
  reg [SUM_W-1:0] comb_big_s2;
  reg [SUM_W-1:0] comb_small_s2;

  always @(posedge clk) begin
    comb_exp_s2   <= comb_exp_s1;
    comb_big_s2   <= comb_big_s1;
    comb_small_s2 <= comb_small_s1 >>> comb_shift_s1;
  end

  // stages 3 and 4: add, low half then high half
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;

  wire [LOW_W:0] comb_low = {1'b0, comb_big_s2[LOW_W-1:0]} + {1'b0, comb_small_s2[LOW_W-1:0]};

  reg [EXP_W-1:0] comb_exp_s3;
  reg [LOW_W-1:0] comb_low_s3;
  reg comb_low_carry_s3;
  reg [HIGH_W-1:0] comb_big_high_s3;
  reg [HIGH_W-1:0] comb_small_high_s3;

  always @(posedge clk) begin
    comb_exp_s3 <= comb_exp_s2;
    comb_low_s3 <= comb_low[LOW_W-1:0];
    comb_low_carry_s3 <= comb_low[LOW_W];
    comb_big_high_s3 <= comb_big_s2[SUM_W-1:LOW_W];
    comb_small_high_s3 <= comb_small_s2[SUM_W-1:LOW_W];
  end

  reg [EXP_W-1:0] comb_exp_s4;
  reg signed [SUM_W-1:0] comb_sum_s4;

  always @(posedge clk) begin
    comb_exp_s4 <= comb_exp_s3;
    comb_sum_s4 <= {
      comb_big_high_s3 + comb_small_high_s3 + {{(HIGH_W - 1) {1'b0}}, comb_low_carry_s3},
      comb_low_s3
    };
  end

  assign comb_exp = comb_exp_s4;
  assign comb_sum = comb_sum_s4;

endmodule
