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
  localparam PART_W = 2 * HALF_W;
  localparam PROD_W = 2 * MANT_W;

  input clk;
  input [MANT_W-1:0] prod_a;
  input [MANT_W-1:0] prod_b;
  output [PROD_W-1:0] prod_y;

  // stage 1: partial products
  reg [PART_W-1:0] prod_hh_s1;
  reg [PART_W-1:0] prod_hl_s1;
  reg [PART_W-1:0] prod_lh_s1;
  reg [PART_W-1:0] prod_ll_s1;

  always @(posedge clk) begin
    prod_hh_s1 <= prod_a[MANT_W-1:HALF_W] * prod_b[MANT_W-1:HALF_W];
    prod_hl_s1 <= prod_a[MANT_W-1:HALF_W] * prod_b[HALF_W-1:0];
    prod_lh_s1 <= prod_a[HALF_W-1:0] * prod_b[MANT_W-1:HALF_W];
    prod_ll_s1 <= prod_a[HALF_W-1:0] * prod_b[HALF_W-1:0];
  end

  // stage 2: the exact product
  wire [PROD_W-1:0] prod_cross = {{HALF_W{1'b0}}, prod_hl_s1, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, prod_lh_s1, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] prod_y_s2;

  always @(posedge clk) begin
    prod_y_s2 <= {prod_hh_s1, prod_ll_s1} + prod_cross;
  end

  assign prod_y = prod_y_s2;

endmodule
