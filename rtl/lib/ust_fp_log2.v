module ust_fp_log2 (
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
  localparam INDEX_W = 6;
  localparam T_W = UST_WIDE_FRAC_W - INDEX_W;
  localparam Q_LO_W = 8;
  localparam SLICE_W = 6;
  localparam C0_W = 31;
  localparam C1_W = 26;
  localparam C2_W = 19;
  localparam VALUE_FRAC_W = C0_W - 1;
  localparam QUAD_PART_W = C2_W + T_W - Q_LO_W + 1;
  localparam INNER_W = C1_W + 1;
  localparam INNER_SUM_W = INNER_W + T_W;
  localparam TOP_W = T_W - 2 * SLICE_W;
  localparam LOWER_W = INNER_W / 2;
  localparam UPPER_W = INNER_W - LOWER_W;
  localparam FIXED_W = UST_EXP_W + VALUE_FRAC_W;
  localparam SUM_W = FIXED_W + T_W;
  localparam LZC_W = 6;
  localparam CHUNK_W = 11;
  localparam CHUNKS = (SUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam CALC_W = UST_EXP_W + 2;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_EXP_W-1:0] BIAS = UST_EXP_BIAS;
  localparam [LZC_W-1:0] LZC_ALL = FIXED_W;
  localparam [LZC_W-1:0] LZC_TOP = FIXED_W - 1;
  // a leading one at the top bit of the fixed-point value has weight 2^(FIXED_W - 1 - VALUE_FRAC_W)
  localparam signed [CALC_W-1:0] RESULT_TOP = UST_EXP_BIAS + FIXED_W - 1 - VALUE_FRAC_W;

  input clk;
  input [UST_WIDE_W-1:0] a;
  output [UST_WIDE_W-1:0] y;

  // leading zeros of the magnitude, FIXED_W when it is zero
  function [LZC_W-1:0] leading_zeros;
    input [FIXED_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = LZC_ALL;
      found = 1'b0;
      for (i = FIXED_W - 1; i >= 0; i = i - 1) begin
        if (value[i] && !found) begin
          leading_zeros = LZC_TOP - i[LZC_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // one carry-save row, sum and carry side by side, the carry out of the top dropped
  function [2*SUM_W-1:0] carry_save;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    input [SUM_W-1:0] third;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W-1:0] carry;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      carry = (first & second) | (first & third) | (second & third);
      carry_save = {carry[SUM_W-2:0], 1'b0, first ^ second ^ third};
    end
  endfunction

  // An add in chunks, each summed for both carries in and picked by the carry of the chunk
  // below, because a plain add of this width is built as one long carry chain.
  function [SUM_W-1:0] select_add;
    input [SUM_W-1:0] left;
    input [SUM_W-1:0] right;
    integer chunk;
    reg carry;
    reg [CHUNKS*CHUNK_W-1:0] left_pad;
    reg [CHUNKS*CHUNK_W-1:0] right_pad;
    // the padding above the sum is added and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg [CHUNKS*CHUNK_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [CHUNK_W:0] sum_0;
    reg [CHUNK_W:0] sum_1;
    begin
      left_pad = {{(CHUNKS * CHUNK_W - SUM_W) {1'b0}}, left};
      right_pad = {{(CHUNKS * CHUNK_W - SUM_W) {1'b0}}, right};
      carry = 1'b0;
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        sum_0 = {1'b0, left_pad[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, right_pad[chunk*CHUNK_W+:CHUNK_W]};
        sum_1 = {1'b0, left_pad[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, right_pad[chunk*CHUNK_W+:CHUNK_W]} +
            {{CHUNK_W{1'b0}}, 1'b1};
        total[chunk*CHUNK_W+:CHUNK_W] = carry ? sum_1[CHUNK_W-1:0] : sum_0[CHUNK_W-1:0];
        carry = carry ? sum_1[CHUNK_W] : sum_0[CHUNK_W];
      end
      select_add = total[SUM_W-1:0];
    end
  endfunction

  // operand fields
  wire log_sign = a[SIGN_BIT];
  wire [UST_EXP_W-1:0] log_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_WIDE_FRAC_W-1:0] log_frac = a[EXP_LSB-1:0];
  wire log_nonpos = log_sign | (log_exp == EXP_ZERO);
  wire log_sat = (log_exp == EXP_SAT);

  wire [C0_W-1:0] log_c0;
  wire [C1_W-1:0] log_c1;
  wire [C2_W-1:0] log_c2;

  ust_fp_log2_table u_table (
      .index(log_frac[UST_WIDE_FRAC_W-1:T_W]),
      .c0   (log_c0),
      .c1   (log_c1),
      .c2   (log_c2)
  );

  // stage 1: table
  // The table keeps c0 below 2^30, so its top bit is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [C0_W-1:0] log_c0_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [C1_W-1:0] log_c1_s1;
  reg signed [C2_W-1:0] log_c2_s1;
  reg [T_W-1:0] log_t_s1;
  reg [UST_EXP_W-1:0] log_int_s1;
  reg log_nonpos_s1;
  reg log_sat_s1;

  always @(posedge clk) begin
    log_c0_s1 <= log_c0;
    log_c1_s1 <= log_c1;
    log_c2_s1 <= log_c2;
    log_t_s1 <= log_frac[T_W-1:0];
    log_int_s1 <= log_exp - BIAS;
    log_nonpos_s1 <= log_nonpos;
    log_sat_s1 <= log_sat;
  end

  // stage 2: c2 t in two parts of t
  reg signed [QUAD_PART_W-1:0] log_quad_hi_s2;
  reg signed [QUAD_PART_W-1:0] log_quad_lo_s2;
  reg [VALUE_FRAC_W-1:0] log_c0_s2;
  reg signed [C1_W-1:0] log_c1_s2;
  reg [T_W-1:0] log_t_s2;
  reg [UST_EXP_W-1:0] log_int_s2;
  reg log_nonpos_s2;
  reg log_sat_s2;

  always @(posedge clk) begin
    log_quad_hi_s2 <= log_c2_s1 * $signed({1'b0, log_t_s1[T_W-1:Q_LO_W]});
    log_quad_lo_s2 <= log_c2_s1 * $signed({2'b00, log_t_s1[Q_LO_W-1:0]});
    log_c0_s2 <= log_c0_s1[VALUE_FRAC_W-1:0];
    log_c1_s2 <= log_c1_s1;
    log_t_s2 <= log_t_s1;
    log_int_s2 <= log_int_s1;
    log_nonpos_s2 <= log_nonpos_s1;
    log_sat_s2 <= log_sat_s1;
  end

  // stage 3: c1 + c2 t
  // The low bits of c2 t are dropped here and after the sum of stage 5, which floors the
  // result as the table generator assumes.
  wire signed [INNER_SUM_W-1:0] log_quad_hi = {
    {(INNER_SUM_W - QUAD_PART_W - Q_LO_W) {log_quad_hi_s2[QUAD_PART_W-1]}},
    log_quad_hi_s2,
    {Q_LO_W{1'b0}}
  };
  wire signed [INNER_SUM_W-1:0] log_quad_lo = {
    {(INNER_SUM_W - QUAD_PART_W) {log_quad_lo_s2[QUAD_PART_W-1]}}, log_quad_lo_s2
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INNER_SUM_W-1:0] log_inner_sum = $signed(
      {log_c1_s2[C1_W-1], log_c1_s2, {T_W{1'b0}}}
  ) + log_quad_hi + log_quad_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [INNER_W-1:0] log_inner_s3;
  (* keep *) reg [T_W-1:0] log_t_upper_s3;
  (* keep *) reg [T_W-1:0] log_t_lower_s3;
  reg [VALUE_FRAC_W-1:0] log_c0_s3;
  reg [UST_EXP_W-1:0] log_int_s3;
  reg log_nonpos_s3;
  reg log_sat_s3;

  // t is held twice, once for each half of c1 + c2 t, to halve the load on each bit
  always @(posedge clk) begin
    log_inner_s3 <= log_inner_sum[INNER_SUM_W-1:T_W];
    log_t_upper_s3 <= log_t_s2;
    log_t_lower_s3 <= log_t_s2;
    log_c0_s3 <= log_c0_s2;
    log_int_s3 <= log_int_s2;
    log_nonpos_s3 <= log_nonpos_s2;
    log_sat_s3 <= log_sat_s2;
  end

  // stage 4: (c1 + c2 t) t in six parts, two halves of c1 + c2 t by three slices of t
  wire signed [UPPER_W-1:0] log_upper = log_inner_s3[INNER_W-1:LOWER_W];
  wire [LOWER_W-1:0] log_lower = log_inner_s3[LOWER_W-1:0];

  reg signed [UPPER_W+TOP_W-1:0] log_part_uh_s4;
  reg signed [UPPER_W+SLICE_W:0] log_part_um_s4;
  reg signed [UPPER_W+SLICE_W:0] log_part_ul_s4;
  reg [LOWER_W+TOP_W-1:0] log_part_lh_s4;
  reg [LOWER_W+SLICE_W-1:0] log_part_lm_s4;
  reg [LOWER_W+SLICE_W-1:0] log_part_ll_s4;
  reg [VALUE_FRAC_W-1:0] log_c0_s4;
  reg [UST_EXP_W-1:0] log_int_s4;
  reg log_nonpos_s4;
  reg log_sat_s4;

  always @(posedge clk) begin
    log_part_uh_s4 <= log_upper * $signed({1'b0, log_t_upper_s3[T_W-1:2*SLICE_W]});
    log_part_um_s4 <= log_upper * $signed({1'b0, log_t_upper_s3[2*SLICE_W-1:SLICE_W]});
    log_part_ul_s4 <= log_upper * $signed({1'b0, log_t_upper_s3[SLICE_W-1:0]});
    log_part_lh_s4 <= log_lower * log_t_lower_s3[T_W-1:2*SLICE_W];
    log_part_lm_s4 <= log_lower * log_t_lower_s3[2*SLICE_W-1:SLICE_W];
    log_part_ll_s4 <= log_lower * log_t_lower_s3[SLICE_W-1:0];
    log_c0_s4 <= log_c0_s3;
    log_int_s4 <= log_int_s3;
    log_nonpos_s4 <= log_nonpos_s3;
    log_sat_s4 <= log_sat_s3;
  end

  // stage 5: e + c0 + (c1 + c2 t) t in fixed point, e and c0 side by side, with the six parts
  // summed here in one tree
  wire signed [SUM_W-1:0] log_term_uh = {
    {(SUM_W - UPPER_W - TOP_W - 2 * SLICE_W - LOWER_W) {log_part_uh_s4[UPPER_W+TOP_W-1]}},
    log_part_uh_s4,
    {(2 * SLICE_W + LOWER_W) {1'b0}}
  };
  wire signed [SUM_W-1:0] log_term_um = {
    {(SUM_W - UPPER_W - 2 * SLICE_W - 1 - LOWER_W) {log_part_um_s4[UPPER_W+SLICE_W]}},
    log_part_um_s4,
    {(SLICE_W + LOWER_W) {1'b0}}
  };
  wire signed [SUM_W-1:0] log_term_ul = {
    {(SUM_W - UPPER_W - SLICE_W - 1 - LOWER_W) {log_part_ul_s4[UPPER_W+SLICE_W]}},
    log_part_ul_s4,
    {LOWER_W{1'b0}}
  };
  wire signed [SUM_W-1:0] log_term_lh = $signed(
      {{(SUM_W - LOWER_W - TOP_W - 2 * SLICE_W) {1'b0}}, log_part_lh_s4, {(2 * SLICE_W) {1'b0}}}
  );
  wire signed [SUM_W-1:0] log_term_lm = $signed(
      {{(SUM_W - LOWER_W - 2 * SLICE_W) {1'b0}}, log_part_lm_s4, {SLICE_W{1'b0}}}
  );
  wire signed [SUM_W-1:0] log_term_ll = $signed(
      {{(SUM_W - LOWER_W - SLICE_W) {1'b0}}, log_part_ll_s4}
  );
  wire [SUM_W-1:0] log_term_base = {log_int_s4, log_c0_s4, {T_W{1'b0}}};

  // seven terms to two in four carry-save rows, then one add
  wire [2*SUM_W-1:0] log_row_a = carry_save(log_term_base, log_term_uh, log_term_um);
  wire [2*SUM_W-1:0] log_row_b = carry_save(log_term_ul, log_term_lh, log_term_lm);
  wire [2*SUM_W-1:0] log_row_c = carry_save(
      log_row_a[SUM_W-1:0], log_row_a[2*SUM_W-1:SUM_W], log_row_b[SUM_W-1:0]
  );
  wire [2*SUM_W-1:0] log_row_d = carry_save(
      log_row_c[SUM_W-1:0], log_row_c[2*SUM_W-1:SUM_W], log_row_b[2*SUM_W-1:SUM_W]
  );
  wire [2*SUM_W-1:0] log_row_e = carry_save(
      log_row_d[SUM_W-1:0], log_row_d[2*SUM_W-1:SUM_W], log_term_ll
  );
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] log_sum = select_add(log_row_e[SUM_W-1:0], log_row_e[2*SUM_W-1:SUM_W]);
  /* verilator lint_on UNUSEDSIGNAL */

  // the sign is held twice, one copy for each half of the magnitude
  reg [FIXED_W-1:0] log_fixed_s5;
  (* keep *) reg log_neg_upper_s5;
  (* keep *) reg log_neg_lower_s5;
  reg log_nonpos_s5;
  reg log_sat_s5;

  always @(posedge clk) begin
    log_fixed_s5 <= log_sum[SUM_W-1:T_W];
    log_neg_upper_s5 <= log_sum[SUM_W-1];
    log_neg_lower_s5 <= log_sum[SUM_W-1];
    log_nonpos_s5 <= log_nonpos_s4;
    log_sat_s5 <= log_sat_s4;
  end

  // stage 6: magnitude
  wire [FIXED_W-1:0] log_flip = {
    {(FIXED_W - FIXED_W / 2) {log_neg_upper_s5}}, {(FIXED_W / 2) {log_neg_lower_s5}}
  };

  reg [FIXED_W-1:0] log_mag_s6;
  reg log_sign_s6;
  reg log_nonpos_s6;
  reg log_sat_s6;

  always @(posedge clk) begin
    log_mag_s6 <= (log_fixed_s5 ^ log_flip) + {{(FIXED_W - 1) {1'b0}}, log_neg_lower_s5};
    log_sign_s6 <= log_neg_upper_s5;
    log_nonpos_s6 <= log_nonpos_s5;
    log_sat_s6 <= log_sat_s5;
  end

  // stage 7: normalize
  wire [LZC_W-1:0] log_lzc = leading_zeros(log_mag_s6);
  wire [FIXED_W-1:0] log_norm = log_mag_s6 << log_lzc;

  reg [MANT_W-1:0] log_mant_s7;
  reg log_guard_s7;
  reg log_sticky_s7;
  reg [UST_EXP_W-1:0] log_exp_s7;
  reg log_zero_s7;
  reg log_sign_s7;
  reg log_nonpos_s7;
  reg log_sat_s7;

  always @(posedge clk) begin
    log_mant_s7 <= log_norm[FIXED_W-1:FIXED_W-MANT_W];
    log_guard_s7 <= log_norm[FIXED_W-MANT_W-1];
    log_sticky_s7 <= |log_norm[FIXED_W-MANT_W-2:0];
    log_exp_s7 <= RESULT_TOP[UST_EXP_W-1:0] - {{(UST_EXP_W - LZC_W) {1'b0}}, log_lzc};
    log_zero_s7 <= (log_lzc == LZC_ALL);
    log_sign_s7 <= log_sign_s6;
    log_nonpos_s7 <= log_nonpos_s6;
    log_sat_s7 <= log_sat_s6;
  end

  // stage 8: round, the exponent stays between 97 and 134
  wire log_round_up = log_guard_s7 & (log_sticky_s7 | log_mant_s7[0]);
  wire [MANT_W:0] log_mant_rnd = {1'b0, log_mant_s7} + {{MANT_W{1'b0}}, log_round_up};
  wire [UST_EXP_W-1:0] log_exp_rnd = log_exp_s7 + {{(UST_EXP_W - 1) {1'b0}}, log_mant_rnd[MANT_W]};

  reg [UST_WIDE_W-1:0] log_y_s8;

  always @(posedge clk) begin
    if (log_nonpos_s7) begin
      log_y_s8 <= {1'b1, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else if (log_sat_s7) begin
      log_y_s8 <= UST_WIDE_SAT;
    end else if (log_zero_s7) begin
      log_y_s8 <= UST_WIDE_ZERO;
    end else begin
      log_y_s8 <= {log_sign_s7, log_exp_rnd, log_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end
  end

  assign y = log_y_s8;

endmodule
