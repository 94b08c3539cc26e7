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

  localparam TERMS = 2 * UST_JEV_LANES;
  localparam QUADS = TERMS / 4;
  localparam PROD_W = UST_JDOT_MANT_W;
  localparam EXP_W = UST_JDOT_EXP_W;
  localparam SUM_W = UST_JDOT_SUM_W;
  localparam [EXP_W-1:0] FAR_SHIFT = PROD_W;

  input clk;
  input [TERMS*UST_WIDE_W-1:0] dot_a;
  input [TERMS*UST_WIDE_W-1:0] dot_b;
  input [TERMS-1:0] dot_neg;
  output [EXP_W-1:0] dot_exp;
  output signed [SUM_W-1:0] dot_sum;

  // stage 1: partial products and exponent sums
  reg [EXP_W-1:0] dot_exp_s1[0:TERMS-1];
  reg [EXP_W-1:0] dot_quad_s1[0:QUADS-1];
  wire [EXP_W-1:0] dot_exp_sum[0:TERMS-1];
  reg [TERMS-1:0] dot_zero_s1;
  reg [TERMS-1:0] dot_sign_s1;
  wire [PROD_W-1:0] dot_prod[0:TERMS-1];

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [UST_WIDE_W-1:0] term_a = dot_a[term*UST_WIDE_W+:UST_WIDE_W];
      wire [UST_WIDE_W-1:0] term_b = dot_b[term*UST_WIDE_W+:UST_WIDE_W];
      wire [UST_EXP_W-1:0] term_a_exp = term_a[UST_WIDE_W-2:UST_WIDE_FRAC_W];
      wire [UST_EXP_W-1:0] term_b_exp = term_b[UST_WIDE_W-2:UST_WIDE_FRAC_W];
      wire term_zero = (term_a_exp == {UST_EXP_W{1'b0}}) || (term_b_exp == {UST_EXP_W{1'b0}});

      ust_jrot_prod u_prod (
          .clk(clk),
          .prod_a({1'b1, term_a[UST_WIDE_FRAC_W-1:0]}),
          .prod_b({1'b1, term_b[UST_WIDE_FRAC_W-1:0]}),
          .prod_y(dot_prod[term])
      );

      assign dot_exp_sum[term] = term_zero ? {EXP_W{1'b0}} : {1'b0, term_a_exp} + {1'b0, term_b_exp};

      always @(posedge clk) begin
        dot_exp_s1[term]  <= dot_exp_sum[term];
        dot_zero_s1[term] <= term_zero;
        dot_sign_s1[term] <= term_a[UST_WIDE_W-1] ^ term_b[UST_WIDE_W-1] ^ dot_neg[term];
      end
    end
  endgenerate

  function [EXP_W-1:0] max_exp;
    input [EXP_W-1:0] a;
    input [EXP_W-1:0] b;
    begin
      max_exp = (a > b) ? a : b;
    end
  endfunction

  generate
    for (term = 0; term < QUADS; term = term + 1) begin : g_quad
      always @(posedge clk) begin
        dot_quad_s1[term] <= max_exp(
            max_exp(
                dot_exp_sum[4*term], dot_exp_sum[4*term+1]
            ),
            max_exp(
                dot_exp_sum[4*term+2], dot_exp_sum[4*term+3])
        );
      end
    end
  endgenerate

  // The products take three cycles, so the exponents wait one cycle before the largest is found.
  reg [EXP_W-1:0] dot_exp_wait[0:TERMS-1];
  reg [EXP_W-1:0] dot_quad_wait[0:QUADS-1];
  reg [TERMS-1:0] dot_zero_wait;
  reg [TERMS-1:0] dot_sign_wait;
  integer wait_index;

  always @(posedge clk) begin
    for (wait_index = 0; wait_index < TERMS; wait_index = wait_index + 1) begin
      dot_exp_wait[wait_index] <= dot_exp_s1[wait_index];
    end
    for (wait_index = 0; wait_index < QUADS; wait_index = wait_index + 1) begin
      dot_quad_wait[wait_index] <= dot_quad_s1[wait_index];
    end
    dot_zero_wait <= dot_zero_s1;
    dot_sign_wait <= dot_sign_s1;
  end

  // stage 2: exact products and the largest exponent
  reg [EXP_W-1:0] dot_exp_s2[0:TERMS-1];
  reg [TERMS-1:0] dot_zero_s2;
  reg [TERMS-1:0] dot_sign_s2;
  integer index;
  reg [EXP_W-1:0] dot_max_s2;

  // largest exponent as a tree of compares, two levels in stage 1 and three in stage 2; node
  // QUADS-1+k of the stage 2 tree holds the largest of terms 4k to 4k+3
  wire [EXP_W-1:0] max_node[0:2*QUADS-2];

  generate
    for (term = 0; term < QUADS; term = term + 1) begin : g_max_leaf
      assign max_node[QUADS-1+term] = dot_quad_wait[term];
    end
    for (term = 0; term < QUADS - 1; term = term + 1) begin : g_max_node
      assign max_node[term] = (max_node[2*term+1] > max_node[2*term+2]) ? max_node[2*term+1] :
          max_node[2*term+2];
    end
  endgenerate

  wire [EXP_W-1:0] dot_max = max_node[0];

  always @(posedge clk) begin
    for (index = 0; index < TERMS; index = index + 1) begin
      dot_exp_s2[index] <= dot_exp_wait[index];
    end
    dot_zero_s2 <= dot_zero_wait;
    dot_sign_s2 <= dot_sign_wait;
    dot_max_s2  <= dot_max;
  end

  // stage 3: align to the largest product, truncating, and take the ones' complement of a
  // negative term; the ones that complete the negations are counted beside the terms
  reg [SUM_W-1:0] dot_term_s3 [0:TERMS-1];
  reg [SUM_W-1:0] dot_ones_s3;
  reg [EXP_W-1:0] dot_max_s3;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [EXP_W-1:0] align_shift = dot_max_s2 - dot_exp_s2[term];
      wire align_far = (align_shift >= FAR_SHIFT) || dot_zero_s2[term];
      wire [PROD_W-1:0] align_mag = align_far ? {PROD_W{1'b0}} : dot_prod[term] >> align_shift;
      wire [SUM_W-1:0] align_term = {{(SUM_W - PROD_W) {1'b0}}, align_mag};

      always @(posedge clk) begin
        dot_term_s3[term] <= align_term ^ {SUM_W{dot_sign_s2[term]}};
      end
    end
  endgenerate

  reg [SUM_W-1:0] dot_negatives;

  always @(*) begin
    dot_negatives = {SUM_W{1'b0}};
    for (index = 0; index < TERMS; index = index + 1) begin
      dot_negatives = dot_negatives + {{(SUM_W - 1) {1'b0}}, dot_sign_s2[index]};
    end
  end

  always @(posedge clk) begin
    dot_ones_s3 <= dot_negatives;
    dot_max_s3  <= dot_max_s2;
  end

  // stage 4: carry-save tree of the terms and the ones, down to two operands
  function integer level_count;
    input integer level;
    integer count;
    integer step;
    begin
      count = TERMS + 1;
      for (step = 0; step < level; step = step + 1) begin
        count = 2 * (count / 3) + count % 3;
      end
      level_count = count;
    end
  endfunction

  localparam LEVELS = 8;
  localparam OPERANDS = TERMS + 1;

  wire [SUM_W-1:0] tree[0:LEVELS][0:OPERANDS-1]  /* verilator split_var */;

  genvar level;
  genvar operand;
  generate
    for (operand = 0; operand < OPERANDS; operand = operand + 1) begin : g_leaf
      if (operand < TERMS) begin : g_term
        assign tree[0][operand] = dot_term_s3[operand];
      end else begin : g_ones
        assign tree[0][operand] = dot_ones_s3;
      end
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam COUNT = level_count(level);
      localparam GROUPS = COUNT / 3;
      localparam REST = COUNT - 3 * GROUPS;
      localparam NEXT = 2 * GROUPS + REST;
      for (operand = 0; operand < GROUPS; operand = operand + 1) begin : g_save
        wire [SUM_W-1:0] save_a = tree[level][3*operand];
        wire [SUM_W-1:0] save_b = tree[level][3*operand+1];
        wire [SUM_W-1:0] save_c = tree[level][3*operand+2];
        assign tree[level+1][2*operand] = save_a ^ save_b ^ save_c;
        assign tree[level+1][2*operand+1] = {
          (save_a[SUM_W-2:0] & save_b[SUM_W-2:0]) | (save_a[SUM_W-2:0] & save_c[SUM_W-2:0]) |
              (save_b[SUM_W-2:0] & save_c[SUM_W-2:0]),
          1'b0
        };
      end
      for (operand = 0; operand < REST; operand = operand + 1) begin : g_pass
        assign tree[level+1][2*GROUPS+operand] = tree[level][3*GROUPS+operand];
      end
      for (operand = NEXT; operand < OPERANDS; operand = operand + 1) begin : g_unused
        assign tree[level+1][operand] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  reg [SUM_W-1:0] dot_save_s4;
  reg [SUM_W-1:0] dot_carry_s4;
  reg [EXP_W-1:0] dot_max_s4;

  always @(posedge clk) begin
    dot_save_s4  <= tree[LEVELS][0];
    dot_carry_s4 <= tree[LEVELS][1];
    dot_max_s4   <= dot_max_s3;
  end

  // stages 5 and 6: the final add, low half then high half
  localparam LOW_W = SUM_W / 2;
  localparam HIGH_W = SUM_W - LOW_W;

  wire [LOW_W:0] dot_low = {1'b0, dot_save_s4[LOW_W-1:0]} + {1'b0, dot_carry_s4[LOW_W-1:0]};

  reg [LOW_W-1:0] dot_low_s5;
  reg dot_low_carry_s5;
  reg [HIGH_W-1:0] dot_save_high_s5;
  reg [HIGH_W-1:0] dot_carry_high_s5;
  reg [EXP_W-1:0] dot_max_s5;

  always @(posedge clk) begin
    dot_low_s5 <= dot_low[LOW_W-1:0];
    dot_low_carry_s5 <= dot_low[LOW_W];
    dot_save_high_s5 <= dot_save_s4[SUM_W-1:LOW_W];
    dot_carry_high_s5 <= dot_carry_s4[SUM_W-1:LOW_W];
    dot_max_s5 <= dot_max_s4;
  end

  reg signed [SUM_W-1:0] dot_sum_s6;
  reg [EXP_W-1:0] dot_max_s6;

  always @(posedge clk) begin
    dot_sum_s6 <= {
      dot_save_high_s5 + dot_carry_high_s5 + {{(HIGH_W - 1) {1'b0}}, dot_low_carry_s5}, dot_low_s5
    };
    dot_max_s6 <= dot_max_s5;
  end

  assign dot_exp = dot_max_s6;
  assign dot_sum = dot_sum_s6;

endmodule
