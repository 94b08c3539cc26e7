module ust_fp_rsqrt (
    clk,
    a,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam INDEX_W = 8;
  localparam T_W = UST_WIDE_FRAC_W + 1 - INDEX_W;
  localparam T_HALF_W = T_W / 2;
  localparam C0_W = 32;
  localparam C1_W = 23;
  localparam C2_W = 16;
  localparam SLICE_W = 6;
  localparam QUAD_PART_W = C2_W + T_HALF_W + 1;
  localparam INNER_W = C1_W + 1;
  localparam INNER_SUM_W = INNER_W + T_W;
  localparam TOP_W = T_W - 2 * SLICE_W;
  localparam LOWER_W = INNER_W / 2;
  localparam UPPER_W = INNER_W - LOWER_W;
  localparam PROD_W = INNER_W + T_W;
  localparam SUM_W = C0_W + T_W;
  localparam DELAY = UST_RSQRT_LAT - 7;
  localparam CALC_W = UST_EXP_W + 2;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] RESULT_BASE = UST_EXP_BIAS - 1;

  input clk;
  input [UST_WIDE_W-1:0] a;
  output [UST_WIDE_W-1:0] y;

  // operand fields
  wire rsqrt_sign = a[SIGN_BIT];
  wire [UST_EXP_W-1:0] rsqrt_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_WIDE_FRAC_W-1:0] rsqrt_frac = a[EXP_LSB-1:0];
  wire rsqrt_nonpos = rsqrt_sign | (rsqrt_exp == EXP_ZERO);
  wire rsqrt_sat = (rsqrt_exp == EXP_SAT);

  // x = M 2^(2k) with M in [1, 4), so 1/sqrt(x) = 1/sqrt(M) 2^-k
  wire signed [CALC_W-1:0] rsqrt_unbiased = $signed({2'b00, rsqrt_exp}) - BIAS;
  wire signed [CALC_W-1:0] rsqrt_half = rsqrt_unbiased >>> 1;
  wire [INDEX_W-1:0] rsqrt_index = {~rsqrt_exp[0], rsqrt_frac[UST_WIDE_FRAC_W-1:T_W]};

  wire [C0_W-1:0] rsqrt_c0;
  wire [C1_W-1:0] rsqrt_c1;
  wire [C2_W-1:0] rsqrt_c2;

  ust_fp_rsqrt_table u_table (
      .index(rsqrt_index),
      .c0   (rsqrt_c0),
      .c1   (rsqrt_c1),
      .c2   (rsqrt_c2)
  );

  // stage 1: table
  reg [C0_W-1:0] rsqrt_c0_s1;
  reg signed [C1_W-1:0] rsqrt_c1_s1;
  reg signed [C2_W-1:0] rsqrt_c2_s1;
  reg [T_W-1:0] rsqrt_t_s1;
  reg signed [CALC_W-1:0] rsqrt_exp_s1;
  reg rsqrt_nonpos_s1;
  reg rsqrt_sat_s1;

  always @(posedge clk) begin
    rsqrt_c0_s1 <= rsqrt_c0;
    rsqrt_c1_s1 <= rsqrt_c1;
    rsqrt_c2_s1 <= rsqrt_c2;
    rsqrt_t_s1 <= rsqrt_frac[T_W-1:0];
    rsqrt_exp_s1 <= RESULT_BASE - rsqrt_half;
    rsqrt_nonpos_s1 <= rsqrt_nonpos;
    rsqrt_sat_s1 <= rsqrt_sat;
  end

  // stage 2: c2 t in two halves of t
  reg signed [QUAD_PART_W-1:0] rsqrt_quad_hi_s2;
  reg signed [QUAD_PART_W-1:0] rsqrt_quad_lo_s2;
  reg [C0_W-1:0] rsqrt_c0_s2;
  reg signed [C1_W-1:0] rsqrt_c1_s2;
  reg [T_W-1:0] rsqrt_t_s2;
  reg signed [CALC_W-1:0] rsqrt_exp_s2;
  reg rsqrt_nonpos_s2;
  reg rsqrt_sat_s2;

  always @(posedge clk) begin
    rsqrt_quad_hi_s2 <= rsqrt_c2_s1 * $signed({1'b0, rsqrt_t_s1[T_W-1:T_HALF_W]});
    rsqrt_quad_lo_s2 <= rsqrt_c2_s1 * $signed({1'b0, rsqrt_t_s1[T_HALF_W-1:0]});
    rsqrt_c0_s2 <= rsqrt_c0_s1;
    rsqrt_c1_s2 <= rsqrt_c1_s1;
    rsqrt_t_s2 <= rsqrt_t_s1;
    rsqrt_exp_s2 <= rsqrt_exp_s1;
    rsqrt_nonpos_s2 <= rsqrt_nonpos_s1;
    rsqrt_sat_s2 <= rsqrt_sat_s1;
  end

  // stage 3: c1 + c2 t
  // The low bits of c2 t are dropped here and after the sum of stage 6, which floors the
  // result as the table generator assumes.
  wire signed [INNER_SUM_W-1:0] rsqrt_quad_hi = {
    {(INNER_SUM_W - QUAD_PART_W - T_HALF_W) {rsqrt_quad_hi_s2[QUAD_PART_W-1]}},
    rsqrt_quad_hi_s2,
    {T_HALF_W{1'b0}}
  };
  wire signed [INNER_SUM_W-1:0] rsqrt_quad_lo = {
    {(INNER_SUM_W - QUAD_PART_W) {rsqrt_quad_lo_s2[QUAD_PART_W-1]}}, rsqrt_quad_lo_s2
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INNER_SUM_W-1:0] rsqrt_inner_sum = $signed(
      {rsqrt_c1_s2[C1_W-1], rsqrt_c1_s2, {T_W{1'b0}}}
  ) + rsqrt_quad_hi + rsqrt_quad_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [INNER_W-1:0] rsqrt_inner_s3;
  (* keep *) reg [T_W-1:0] rsqrt_t_upper_s3;
  (* keep *) reg [T_W-1:0] rsqrt_t_lower_s3;
  reg [C0_W-1:0] rsqrt_c0_s3;
  reg signed [CALC_W-1:0] rsqrt_exp_s3;
  reg rsqrt_nonpos_s3;
  reg rsqrt_sat_s3;

  // t is held twice, once for each half of c1 + c2 t, to halve the load on each bit
  always @(posedge clk) begin
    rsqrt_inner_s3 <= rsqrt_inner_sum[INNER_SUM_W-1:T_W];
    rsqrt_t_upper_s3 <= rsqrt_t_s2;
    rsqrt_t_lower_s3 <= rsqrt_t_s2;
    rsqrt_c0_s3 <= rsqrt_c0_s2;
    rsqrt_exp_s3 <= rsqrt_exp_s2;
    rsqrt_nonpos_s3 <= rsqrt_nonpos_s2;
    rsqrt_sat_s3 <= rsqrt_sat_s2;
  end

  // stage 4: (c1 + c2 t) t in six parts, two halves of c1 + c2 t by three slices of t
  wire signed [UPPER_W-1:0] rsqrt_upper = rsqrt_inner_s3[INNER_W-1:LOWER_W];
  wire [LOWER_W-1:0] rsqrt_lower = rsqrt_inner_s3[LOWER_W-1:0];

  reg signed [UPPER_W+TOP_W-1:0] rsqrt_part_uh_s4;
  reg signed [UPPER_W+SLICE_W:0] rsqrt_part_um_s4;
  reg signed [UPPER_W+SLICE_W:0] rsqrt_part_ul_s4;
  reg [LOWER_W+TOP_W-1:0] rsqrt_part_lh_s4;
  reg [LOWER_W+SLICE_W-1:0] rsqrt_part_lm_s4;
  reg [LOWER_W+SLICE_W-1:0] rsqrt_part_ll_s4;
  reg [C0_W-1:0] rsqrt_c0_s4;
  reg signed [CALC_W-1:0] rsqrt_exp_s4;
  reg rsqrt_nonpos_s4;
  reg rsqrt_sat_s4;

  always @(posedge clk) begin
    rsqrt_part_uh_s4 <= rsqrt_upper * $signed({1'b0, rsqrt_t_upper_s3[T_W-1:2*SLICE_W]});
    rsqrt_part_um_s4 <= rsqrt_upper * $signed({1'b0, rsqrt_t_upper_s3[2*SLICE_W-1:SLICE_W]});
    rsqrt_part_ul_s4 <= rsqrt_upper * $signed({1'b0, rsqrt_t_upper_s3[SLICE_W-1:0]});
    rsqrt_part_lh_s4 <= rsqrt_lower * rsqrt_t_lower_s3[T_W-1:2*SLICE_W];
    rsqrt_part_lm_s4 <= rsqrt_lower * rsqrt_t_lower_s3[2*SLICE_W-1:SLICE_W];
    rsqrt_part_ll_s4 <= rsqrt_lower * rsqrt_t_lower_s3[SLICE_W-1:0];
    rsqrt_c0_s4 <= rsqrt_c0_s3;
    rsqrt_exp_s4 <= rsqrt_exp_s3;
    rsqrt_nonpos_s4 <= rsqrt_nonpos_s3;
    rsqrt_sat_s4 <= rsqrt_sat_s3;
  end

  // stage 5: sum of the parts
  wire signed [PROD_W-1:0] rsqrt_part_uh = {rsqrt_part_uh_s4, {(LOWER_W + 2 * SLICE_W) {1'b0}}};
  wire signed [PROD_W-1:0] rsqrt_part_um = {
    {(PROD_W - UPPER_W - SLICE_W - 1 - LOWER_W - SLICE_W) {rsqrt_part_um_s4[UPPER_W+SLICE_W]}},
    rsqrt_part_um_s4,
    {(LOWER_W + SLICE_W) {1'b0}}
  };
  wire signed [PROD_W-1:0] rsqrt_part_ul = {
    {(PROD_W - UPPER_W - SLICE_W - 1 - LOWER_W) {rsqrt_part_ul_s4[UPPER_W+SLICE_W]}},
    rsqrt_part_ul_s4,
    {LOWER_W{1'b0}}
  };
  wire signed [PROD_W-1:0] rsqrt_part_lh = {
    {(PROD_W - LOWER_W - TOP_W - 2 * SLICE_W) {1'b0}}, rsqrt_part_lh_s4, {(2 * SLICE_W) {1'b0}}
  };
  wire signed [PROD_W-1:0] rsqrt_part_lm = {
    {(PROD_W - LOWER_W - 2 * SLICE_W) {1'b0}}, rsqrt_part_lm_s4, {SLICE_W{1'b0}}
  };
  wire signed [PROD_W-1:0] rsqrt_part_ll = {
    {(PROD_W - LOWER_W - SLICE_W) {1'b0}}, rsqrt_part_ll_s4
  };

  reg signed [PROD_W-1:0] rsqrt_prod_s5;
  reg [C0_W-1:0] rsqrt_c0_s5;
  reg signed [CALC_W-1:0] rsqrt_exp_s5;
  reg rsqrt_nonpos_s5;
  reg rsqrt_sat_s5;

  always @(posedge clk) begin
    rsqrt_prod_s5 <= rsqrt_part_uh + rsqrt_part_um + rsqrt_part_ul + rsqrt_part_lh +
        rsqrt_part_lm + rsqrt_part_ll;
    rsqrt_c0_s5 <= rsqrt_c0_s4;
    rsqrt_exp_s5 <= rsqrt_exp_s4;
    rsqrt_nonpos_s5 <= rsqrt_nonpos_s4;
    rsqrt_sat_s5 <= rsqrt_sat_s4;
  end

  // stage 6: c0 + (c1 + c2 t) t
  wire signed [SUM_W-1:0] rsqrt_prod = {
    {(SUM_W - PROD_W) {rsqrt_prod_s5[PROD_W-1]}}, rsqrt_prod_s5
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] rsqrt_sum = $signed({rsqrt_c0_s5, {T_W{1'b0}}}) + rsqrt_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [C0_W-1:0] rsqrt_value_s6;
  reg signed [CALC_W-1:0] rsqrt_exp_s6;
  reg rsqrt_nonpos_s6;
  reg rsqrt_sat_s6;

  always @(posedge clk) begin
    rsqrt_value_s6 <= rsqrt_sum[SUM_W-1:T_W];
    rsqrt_exp_s6 <= rsqrt_exp_s5;
    rsqrt_nonpos_s6 <= rsqrt_nonpos_s5;
    rsqrt_sat_s6 <= rsqrt_sat_s5;
  end

  // stage 7: round; the table generator holds the value strictly inside (2^29, 2^30)
  wire [MANT_W-1:0] rsqrt_mant = rsqrt_value_s6[C0_W-3:C0_W-2-MANT_W];
  wire rsqrt_guard = rsqrt_value_s6[C0_W-3-MANT_W];
  wire rsqrt_sticky = |rsqrt_value_s6[C0_W-4-MANT_W:0];
  wire signed [CALC_W-1:0] rsqrt_exp_norm = rsqrt_exp_s6;

  wire rsqrt_round_up = rsqrt_guard & (rsqrt_sticky | rsqrt_mant[0]);
  wire [MANT_W:0] rsqrt_mant_rnd = {1'b0, rsqrt_mant} + {{MANT_W{1'b0}}, rsqrt_round_up};
  // the result exponent always lies between 62 and 191, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CALC_W-1:0] rsqrt_exp_rnd = rsqrt_exp_norm + $signed(
      {{(CALC_W - 1) {1'b0}}, rsqrt_mant_rnd[MANT_W]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg [UST_WIDE_W-1:0] rsqrt_y_s7;

  always @(posedge clk) begin
    if (rsqrt_nonpos_s6) begin
      rsqrt_y_s7 <= UST_WIDE_SAT;
    end else if (rsqrt_sat_s6) begin
      rsqrt_y_s7 <= UST_WIDE_ZERO;
    end else begin
      rsqrt_y_s7 <= {1'b0, rsqrt_exp_rnd[UST_EXP_W-1:0], rsqrt_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end
  end

  // output delay to the fixed latency
  reg [UST_WIDE_W-1:0] rsqrt_delay[0:DELAY-1];
  integer i;

  always @(posedge clk) begin
    rsqrt_delay[0] <= rsqrt_y_s7;
    for (i = 1; i < DELAY; i = i + 1) begin
      rsqrt_delay[i] <= rsqrt_delay[i-1];
    end
  end

  assign y = rsqrt_delay[DELAY-1];

endmodule
