module ust_jrot_prod (
    clk,
    prod_a,
    prod_b,
    prod_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam QUARTER_W = HALF_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam SUB_W = HALF_W + QUARTER_W;
  localparam PROD_W = 2 * MANT_W;

  input clk;
  input [MANT_W-1:0] prod_a;
  input [MANT_W-1:0] prod_b;
  output [PROD_W-1:0] prod_y;

  // stage 1: products of a half of a and a quarter of b, because a 12 x 12 product from a
  // register does not fit in one cycle of the slow corner in this unit
  wire [QUARTER_W-1:0] prod_b_part[0:3];
  reg [SUB_W-1:0] prod_high_sub_s1[0:3];
  reg [SUB_W-1:0] prod_low_sub_s1[0:3];
  integer part;

  assign prod_b_part[0] = prod_b[QUARTER_W-1:0];
  assign prod_b_part[1] = prod_b[HALF_W-1:QUARTER_W];
  assign prod_b_part[2] = prod_b[HALF_W+QUARTER_W-1:HALF_W];
  assign prod_b_part[3] = prod_b[MANT_W-1:HALF_W+QUARTER_W];

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      prod_high_sub_s1[part] <= prod_a[MANT_W-1:HALF_W] * prod_b_part[part];
      prod_low_sub_s1[part]  <= prod_a[HALF_W-1:0] * prod_b_part[part];
    end
  end

  // stage 2: partial products
  function [PART_W-1:0] joined;
    input [SUB_W-1:0] upper;
    input [SUB_W-1:0] lower;
    begin
      joined = {upper, {QUARTER_W{1'b0}}} + {{QUARTER_W{1'b0}}, lower};
    end
  endfunction

  reg [PART_W-1:0] prod_hh_s2;
  reg [PART_W-1:0] prod_hl_s2;
  reg [PART_W-1:0] prod_lh_s2;
  reg [PART_W-1:0] prod_ll_s2;

  always @(posedge clk) begin
    prod_hh_s2 <= joined(prod_high_sub_s1[3], prod_high_sub_s1[2]);
    prod_hl_s2 <= joined(prod_high_sub_s1[1], prod_high_sub_s1[0]);
    prod_lh_s2 <= joined(prod_low_sub_s1[3], prod_low_sub_s1[2]);
    prod_ll_s2 <= joined(prod_low_sub_s1[1], prod_low_sub_s1[0]);
  end

  // stage 3: the exact product
  wire [PROD_W-1:0] prod_cross = {{HALF_W{1'b0}}, prod_hl_s2, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, prod_lh_s2, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] prod_y_s3;

  always @(posedge clk) begin
    prod_y_s3 <= {prod_hh_s2, prod_ll_s2} + prod_cross;
  end

  assign prod_y = prod_y_s3;

endmodule
