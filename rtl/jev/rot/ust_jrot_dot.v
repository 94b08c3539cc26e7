module ust_jrot_dot (
    clk,
    dot_a,
    dot_b,
    dot_neg,
    dot_exp,
    dot_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter TERMS = 32;

  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam PROD_W = UST_JDOT_MANT_W;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;
  localparam GROUP = 4;
  localparam SUMS1 = TERMS / GROUP;
  localparam SUMS2 = SUMS1 / GROUP;
  localparam [EXP_W-1:0] FAR_SHIFT = PROD_W;

  input clk;
  input [TERMS*UST_WIDE_W-1:0] dot_a;
  input [TERMS*UST_WIDE_W-1:0] dot_b;
  input [TERMS-1:0] dot_neg;
  output [EXP_W-1:0] dot_exp;
  output signed [SUM_W-1:0] dot_sum;

  // stage 1: partial products and exponent sums
  reg [PART_W-1:0] dot_hh_s1[0:TERMS-1];
  reg [PART_W-1:0] dot_hl_s1[0:TERMS-1];
  reg [PART_W-1:0] dot_lh_s1[0:TERMS-1];
  reg [PART_W-1:0] dot_ll_s1[0:TERMS-1];
  reg [EXP_W-1:0] dot_exp_s1[0:TERMS-1];
  reg [TERMS-1:0] dot_zero_s1;
  reg [TERMS-1:0] dot_sign_s1;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [UST_WIDE_W-1:0] term_a = dot_a[term*UST_WIDE_W+:UST_WIDE_W];
      wire [UST_WIDE_W-1:0] term_b = dot_b[term*UST_WIDE_W+:UST_WIDE_W];
      wire [UST_EXP_W-1:0] term_a_exp = term_a[UST_WIDE_W-2:UST_WIDE_FRAC_W];
      wire [UST_EXP_W-1:0] term_b_exp = term_b[UST_WIDE_W-2:UST_WIDE_FRAC_W];
      wire term_zero = (term_a_exp == {UST_EXP_W{1'b0}}) || (term_b_exp == {UST_EXP_W{1'b0}});
      wire [MANT_W-1:0] term_a_mant = {1'b1, term_a[UST_WIDE_FRAC_W-1:0]};
      wire [MANT_W-1:0] term_b_mant = {1'b1, term_b[UST_WIDE_FRAC_W-1:0]};

      always @(posedge clk) begin
        dot_hh_s1[term] <= term_a_mant[MANT_W-1:HALF_W] * term_b_mant[MANT_W-1:HALF_W];
        dot_hl_s1[term] <= term_a_mant[MANT_W-1:HALF_W] * term_b_mant[HALF_W-1:0];
        dot_lh_s1[term] <= term_a_mant[HALF_W-1:0] * term_b_mant[MANT_W-1:HALF_W];
        dot_ll_s1[term] <= term_a_mant[HALF_W-1:0] * term_b_mant[HALF_W-1:0];
        dot_exp_s1[term] <= term_zero ? {EXP_W{1'b0}} : {1'b0, term_a_exp} + {1'b0, term_b_exp};
        dot_zero_s1[term] <= term_zero;
        dot_sign_s1[term] <= term_a[UST_WIDE_W-1] ^ term_b[UST_WIDE_W-1] ^ dot_neg[term];
      end
    end
  endgenerate

  // stage 2: exact products and the largest exponent
  reg [PROD_W-1:0] dot_mant_s2[0:TERMS-1];
  reg [EXP_W-1:0] dot_exp_s2[0:TERMS-1];
  reg [TERMS-1:0] dot_sign_s2;
  reg [EXP_W-1:0] dot_max_s2;
  reg [EXP_W-1:0] dot_max;
  integer index;

  always @(*) begin
    dot_max = {EXP_W{1'b0}};
    for (index = 0; index < TERMS; index = index + 1) begin
      if (dot_exp_s1[index] > dot_max) dot_max = dot_exp_s1[index];
    end
  end

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_prod
      wire [PROD_W-1:0] prod_cross = {{HALF_W{1'b0}}, dot_hl_s1[term], {HALF_W{1'b0}}} +
          {{HALF_W{1'b0}}, dot_lh_s1[term], {HALF_W{1'b0}}};
      wire [PROD_W-1:0] prod_full = {dot_hh_s1[term], dot_ll_s1[term]} + prod_cross;

      always @(posedge clk) begin
        dot_mant_s2[term] <= dot_zero_s1[term] ? {PROD_W{1'b0}} : prod_full;
        dot_exp_s2[term]  <= dot_exp_s1[term];
      end
    end
  endgenerate

  always @(posedge clk) begin
    dot_sign_s2 <= dot_sign_s1;
    dot_max_s2  <= dot_max;
  end

  // stage 3: align to the largest product, truncating, and apply the sign
  reg signed [SUM_W-1:0] dot_term_s3[0:TERMS-1];
  reg [EXP_W-1:0] dot_max_s3;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [EXP_W-1:0] align_shift = dot_max_s2 - dot_exp_s2[term];
      wire align_far = (align_shift >= FAR_SHIFT);
      wire [PROD_W-1:0] align_mag = align_far ? {PROD_W{1'b0}} : dot_mant_s2[term] >> align_shift;
      wire signed [SUM_W-1:0] align_term = $signed({{(SUM_W - PROD_W) {1'b0}}, align_mag});

      always @(posedge clk) begin
        dot_term_s3[term] <= dot_sign_s2[term] ? -align_term : align_term;
      end
    end
  endgenerate

  always @(posedge clk) begin
    dot_max_s3 <= dot_max_s2;
  end

  // stages 4 to 6: sums of four, four, then two
  reg signed [SUM_W-1:0] dot_sum_s4[0:SUMS1-1];
  reg signed [SUM_W-1:0] dot_sum_s5[0:SUMS2-1];
  reg signed [SUM_W-1:0] dot_sum_s6;
  reg [EXP_W-1:0] dot_max_s4;
  reg [EXP_W-1:0] dot_max_s5;
  reg [EXP_W-1:0] dot_max_s6;
  integer group;
  reg signed [SUM_W-1:0] dot_last;

  always @(posedge clk) begin
    for (group = 0; group < SUMS1; group = group + 1) begin
      dot_sum_s4[group] <= dot_term_s3[GROUP*group] + dot_term_s3[GROUP*group+1] +
          dot_term_s3[GROUP*group+2] + dot_term_s3[GROUP*group+3];
    end
    for (group = 0; group < SUMS2; group = group + 1) begin
      dot_sum_s5[group] <= dot_sum_s4[GROUP*group] + dot_sum_s4[GROUP*group+1] +
          dot_sum_s4[GROUP*group+2] + dot_sum_s4[GROUP*group+3];
    end
    dot_sum_s6 <= dot_last;
    dot_max_s4 <= dot_max_s3;
    dot_max_s5 <= dot_max_s4;
    dot_max_s6 <= dot_max_s5;
  end

  always @(*) begin
    dot_last = {SUM_W{1'b0}};
    for (group = 0; group < SUMS2; group = group + 1) begin
      dot_last = dot_last + dot_sum_s5[group];
    end
  end

  assign dot_exp = dot_max_s6;
  assign dot_sum = dot_sum_s6;

endmodule
