// Stand-ins for the arithmetic blocks of ust_jrot_gram, read on both sides of the row 15 job. Each
// has its block's ports and latency and carries, in place of a value, which inputs it was given:
// the two low operand bits of a dot product, and the tags of both operands of a combine. The
// exponents are tied to zero, because each exponent register of the unit loads under the same
// enable as its sum.

module ust_jrot_dot (
    clk,
    dot_a,
    dot_b,
    dot_neg,
    dot_exp,
    dot_sum
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"

  localparam LAT = 7;
  localparam TERMS = 2 * UST_JEV_LANES;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;

  input clk;
  input [TERMS*UST_WIDE_W-1:0] dot_a;
  input [TERMS*UST_WIDE_W-1:0] dot_b;
  input [TERMS-1:0] dot_neg;
  output [EXP_W-1:0] dot_exp;
  output signed [SUM_W-1:0] dot_sum;

  reg [1:0] stage[0:LAT-1];
  integer i;

  always @(posedge clk) begin
    stage[0] <= dot_a[1:0];
    for (i = 1; i < LAT; i = i + 1) stage[i] <= stage[i-1];
  end

  assign dot_exp = {EXP_W{1'b0}};
  assign dot_sum = {{(SUM_W - 2) {1'b0}}, stage[LAT-1]};
endmodule

module ust_jrot_comb (
    clk,
    comb_a_exp,
    comb_a_sum,
    comb_b_exp,
    comb_b_sum,
    comb_exp,
    comb_sum
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"

  localparam LAT = 4;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;

  input clk;
  input [EXP_W-1:0] comb_a_exp;
  input signed [SUM_W-1:0] comb_a_sum;
  input [EXP_W-1:0] comb_b_exp;
  input signed [SUM_W-1:0] comb_b_sum;
  output [EXP_W-1:0] comb_exp;
  output signed [SUM_W-1:0] comb_sum;

  // A dot product's tag sits in bits 1:0. Bits 5:4 and 1:0 of each operand are kept, the first
  // operand's in 7:4 and the second's in 3:0, so two levels of combines keep all four tags.
  reg [7:0] stage[0:LAT-1];
  integer i;

  always @(posedge clk) begin
    stage[0] <= {comb_a_sum[5:4], comb_a_sum[1:0], comb_b_sum[5:4], comb_b_sum[1:0]};
    for (i = 1; i < LAT; i = i + 1) stage[i] <= stage[i-1];
  end

  assign comb_exp = {EXP_W{1'b0}};
  assign comb_sum = {{(SUM_W - 8) {1'b0}}, stage[LAT-1]};
endmodule

module ust_jrot_round (
    clk,
    round_exp,
    round_neg,
    round_ones,
    round_y
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"

  localparam LAT = 4;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam MAG_W = UST_JDOT_SUM_W - 1;

  input clk;
  input [EXP_W-1:0] round_exp;
  input round_neg;
  input [MAG_W-1:0] round_ones;
  output [UST_WIDE_W-1:0] round_y;

  reg [8:0] stage[0:LAT-1];
  integer i;

  always @(posedge clk) begin
    stage[0] <= {round_neg, round_ones[7:0]};
    for (i = 1; i < LAT; i = i + 1) stage[i] <= stage[i-1];
  end

  assign round_y = {{(UST_WIDE_W - 9) {1'b0}}, stage[LAT-1]};
endmodule
