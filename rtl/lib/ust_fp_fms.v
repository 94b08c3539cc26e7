module ust_fp_fms (
    clk,
    c,
    a,
    b,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The product operands a and b may carry a wider exponent (the solver's UST_XEXP_W). Only
  // the result is flushed or saturated to the wide format.
  parameter PROD_EXP_W = UST_EXP_W;

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam PROD_WORD_W = 1 + PROD_EXP_W + UST_WIDE_FRAC_W;
  localparam PROD_SIGN_BIT = PROD_WORD_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = 2 * HALF_W;
  localparam PROD_W = 2 * MANT_W;
  localparam GUARD_W = 2;
  localparam C_TOP = PROD_W + GUARD_W + 2;
  localparam WIN_W = C_TOP + MANT_W;
  localparam SUM_W = WIN_W + 1;
  localparam CHUNK_W = 13;
  localparam PROD_CHUNK_W = 12;
  localparam CHUNKS = (SUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam LESS_CHUNKS = (WIN_W + 7) / 8;
  localparam SHIFT_W = 7;
  localparam LZC_W = 7;
  localparam CALC_W = PROD_EXP_W + 4;
  localparam C_PAD_W = CALC_W - UST_EXP_W;
  localparam P_PAD_W = CALC_W - PROD_EXP_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [PROD_EXP_W-1:0] PROD_EXP_ZERO = 0;
  localparam [PROD_EXP_W-1:0] PROD_EXP_SAT = {PROD_EXP_W{1'b1}};
  localparam signed [CALC_W-1:0] PROD_BIAS = 2 * ((1 << (PROD_EXP_W - 1)) - 1) - UST_EXP_BIAS - 1;
  localparam signed [CALC_W-1:0] C_OFFSET = MANT_W + GUARD_W;
  localparam signed [CALC_W-1:0] C_TOP_S = C_TOP;
  localparam signed [CALC_W-1:0] FAR_SHIFT = WIN_W;
  localparam signed [CALC_W-1:0] RESULT_OFFSET = PROD_W + GUARD_W - 1;
  localparam signed [CALC_W-1:0] EXP_MAX = UST_EXP_SAT - 1;
  localparam signed [CALC_W-1:0] EXP_MIN = 1;
  localparam NORM_W = 1 << LZC_W;
  localparam [LZC_W-1:0] LZC_TOP = SUM_W - 1;

  input clk;
  input [UST_WIDE_W-1:0] c;
  input [PROD_WORD_W-1:0] a;
  input [PROD_WORD_W-1:0] b;
  output [UST_WIDE_W-1:0] y;

  // Leading zeros of the padded sum by a tree of pairs, each giving a valid bit and a count,
  // so the count does not wait on any shifted data.
  function [LZC_W-1:0] leading_zeros;
    input [NORM_W-1:0] value;
    integer level;
    integer group;
    reg [NORM_W-1:0] valid;
    reg [NORM_W*LZC_W-1:0] count;
    reg [NORM_W-1:0] next_valid;
    reg [NORM_W*LZC_W-1:0] next_count;
    begin
      for (group = 0; group < NORM_W; group = group + 1) begin
        valid[group] = value[NORM_W-1-group];
      end
      count = {(NORM_W * LZC_W) {1'b0}};
      for (level = 1; level <= LZC_W; level = level + 1) begin
        next_valid = {NORM_W{1'b0}};
        next_count = {(NORM_W * LZC_W) {1'b0}};
        for (group = 0; group < (NORM_W >> level); group = group + 1) begin
          next_valid[group] = valid[2*group] | valid[2*group+1];
          next_count[group*LZC_W+:LZC_W] = valid[2*group] ? count[2*group*LZC_W+:LZC_W] :
              (count[(2*group+1)*LZC_W+:LZC_W] | (1 << (level - 1)));
        end
        valid = next_valid;
        count = next_count;
      end
      leading_zeros = count[LZC_W-1:0];
    end
  endfunction

  // A window-wide add in chunks, each summed for both carries in and picked by
  // the carry of the chunk below, because a plain add of this width is built
  // as one long carry chain that misses the clock.
  function [SUM_W-1:0] select_add;
    input [SUM_W-1:0] left;
    input [SUM_W-1:0] right;
    input carry_in;
    integer chunk;
    reg carry;
    reg [CHUNKS*CHUNK_W-1:0] left_pad;
    reg [CHUNKS*CHUNK_W-1:0] right_pad;
    // the padding above the window is summed and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg [CHUNKS*CHUNK_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [CHUNK_W:0] sum_0;
    reg [CHUNK_W:0] sum_1;
    begin
      left_pad = {{(CHUNKS * CHUNK_W - SUM_W) {1'b0}}, left};
      right_pad = {{(CHUNKS * CHUNK_W - SUM_W) {1'b0}}, right};
      carry = carry_in;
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

  // The product's three rows go through one carry-save row and a chunked add
  // of the same kind.
  function [PROD_W-1:0] product_add;
    input [PROD_W-1:0] first;
    input [PROD_W-1:0] second;
    input [PROD_W-1:0] third;
    integer chunk;
    reg carry;
    reg [PROD_W-1:0] save_sum;
    // the carry out of the top falls outside the product
    /* verilator lint_off UNUSEDSIGNAL */
    reg [PROD_W-1:0] save_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [PROD_W-1:0] left;
    reg [PROD_CHUNK_W:0] sum_0;
    reg [PROD_CHUNK_W:0] sum_1;
    begin
      save_sum = first ^ second ^ third;
      save_carry = (first & second) | (first & third) | (second & third);
      left = {save_carry[PROD_W-2:0], 1'b0};
      carry = 1'b0;
      for (chunk = 0; chunk < PROD_W / PROD_CHUNK_W; chunk = chunk + 1) begin
        sum_0 = {1'b0, left[chunk*PROD_CHUNK_W+:PROD_CHUNK_W]} +
            {1'b0, save_sum[chunk*PROD_CHUNK_W+:PROD_CHUNK_W]};
        sum_1 = {1'b0, left[chunk*PROD_CHUNK_W+:PROD_CHUNK_W]} +
            {1'b0, save_sum[chunk*PROD_CHUNK_W+:PROD_CHUNK_W]} + {{PROD_CHUNK_W{1'b0}}, 1'b1};
        product_add[chunk*PROD_CHUNK_W+:PROD_CHUNK_W] = carry ? sum_1[PROD_CHUNK_W-1:0] :
            sum_0[PROD_CHUNK_W-1:0];
        carry = carry ? sum_1[PROD_CHUNK_W] : sum_0[PROD_CHUNK_W];
      end
    end
  endfunction

  // each bit of a window from the copy of its byte
  function [WIN_W-1:0] byte_spread;
    input [LESS_CHUNKS-1:0] parts;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WIN_W; bit_index = bit_index + 1) begin
        byte_spread[bit_index] = parts[bit_index/8];
      end
    end
  endfunction

  // The order of the two windows is compared a byte at a time, apart from the
  // adders, so the pick of the magnitude waits on a short tree rather than on
  // the carry out of the subtraction.
  function window_less;
    input [WIN_W-1:0] left;
    input [WIN_W-1:0] right;
    integer part;
    reg [LESS_CHUNKS*8-1:0] left_pad;
    reg [LESS_CHUNKS*8-1:0] right_pad;
    begin
      left_pad = {{(LESS_CHUNKS * 8 - WIN_W) {1'b0}}, left};
      right_pad = {{(LESS_CHUNKS * 8 - WIN_W) {1'b0}}, right};
      window_less = 1'b0;
      for (part = 0; part < LESS_CHUNKS; part = part + 1) begin
        window_less = (left_pad[part*8+:8] < right_pad[part*8+:8]) ||
            ((left_pad[part*8+:8] == right_pad[part*8+:8]) && window_less);
      end
    end
  endfunction

  // operand fields
  wire [PROD_EXP_W-1:0] fms_a_exp = a[PROD_SIGN_BIT-1:EXP_LSB];
  wire [PROD_EXP_W-1:0] fms_b_exp = b[PROD_SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] fms_c_exp = c[SIGN_BIT-1:EXP_LSB];
  wire fms_prod_zero = (fms_a_exp == PROD_EXP_ZERO) || (fms_b_exp == PROD_EXP_ZERO);
  wire fms_prod_sat = (fms_a_exp == PROD_EXP_SAT) || (fms_b_exp == PROD_EXP_SAT);
  wire fms_c_zero = (fms_c_exp == EXP_ZERO);
  wire fms_c_sat = (fms_c_exp == EXP_SAT);
  wire [MANT_W-1:0] fms_a_mant = {1'b1, a[EXP_LSB-1:0]};
  wire [MANT_W-1:0] fms_b_mant = {1'b1, b[EXP_LSB-1:0]};

  // The window has the product at bits PROD_W+1..2. c sits with its lsb at bit
  // c_exp - prod_exp + C_OFFSET, moved no higher than C_TOP. When it would go
  // higher the product only decides the sticky bit, and the window is
  // referred to c instead. A zero product leaves c alone at the top.
  wire signed [CALC_W-1:0] fms_prod_exp = $signed(
      {{P_PAD_W{1'b0}}, fms_a_exp}
  ) + $signed(
      {{P_PAD_W{1'b0}}, fms_b_exp}
  ) - PROD_BIAS;
  wire signed [CALC_W-1:0] fms_c_pos = $signed({{C_PAD_W{1'b0}}, fms_c_exp}) - fms_prod_exp + C_OFFSET;
  wire fms_far_above = !fms_c_zero && !fms_prod_zero && (fms_c_pos > C_TOP_S);
  wire fms_c_top = fms_far_above || fms_prod_zero;
  wire signed [CALC_W-1:0] fms_right = fms_c_top ? {CALC_W{1'b0}} : C_TOP_S - fms_c_pos;
  wire signed [CALC_W-1:0] fms_ref_exp = fms_c_top ? $signed(
      {{C_PAD_W{1'b0}}, fms_c_exp}
  ) - C_TOP_S + C_OFFSET : fms_prod_exp;

  // stage 1: partial products and the c shift
  reg [PART_W-1:0] fms_hh_s1;
  reg [PART_W-1:0] fms_hl_s1;
  reg [PART_W-1:0] fms_lh_s1;
  reg [PART_W-1:0] fms_ll_s1;
  reg [MANT_W-1:0] fms_c_mant_s1;
  reg [SHIFT_W-1:0] fms_right_s1;
  reg fms_c_gone_s1;
  reg fms_far_above_s1;
  reg signed [CALC_W-1:0] fms_ref_exp_s1;
  reg fms_prod_sign_s1;
  reg fms_c_sign_s1;
  reg fms_prod_zero_s1;
  // the subtraction flag again, once a byte of the window, for the inversion of stage 2
  (* keep *) reg [LESS_CHUNKS-1:0] fms_sub_part_s1;
  reg fms_prod_sat_s1;
  reg fms_c_sat_s1;

  always @(posedge clk) begin
    fms_hh_s1 <= fms_a_mant[MANT_W-1:HALF_W] * fms_b_mant[MANT_W-1:HALF_W];
    fms_hl_s1 <= fms_a_mant[MANT_W-1:HALF_W] * fms_b_mant[HALF_W-1:0];
    fms_lh_s1 <= fms_a_mant[HALF_W-1:0] * fms_b_mant[MANT_W-1:HALF_W];
    fms_ll_s1 <= fms_a_mant[HALF_W-1:0] * fms_b_mant[HALF_W-1:0];
    fms_c_mant_s1 <= fms_c_zero ? {MANT_W{1'b0}} : {1'b1, c[EXP_LSB-1:0]};
    fms_right_s1 <= fms_right[SHIFT_W-1:0];
    fms_c_gone_s1 <= (fms_right >= FAR_SHIFT);
    fms_far_above_s1 <= fms_far_above;
    fms_ref_exp_s1 <= fms_ref_exp;
    fms_prod_sign_s1 <= ~(a[PROD_SIGN_BIT] ^ b[PROD_SIGN_BIT]);
    fms_c_sign_s1 <= c[SIGN_BIT];
    fms_prod_zero_s1 <= fms_prod_zero;
    fms_sub_part_s1 <= {LESS_CHUNKS{
      !fms_prod_zero && (~(a[PROD_SIGN_BIT] ^ b[PROD_SIGN_BIT]) ^ c[SIGN_BIT])
    }};
    fms_prod_sat_s1 <= fms_prod_sat && !fms_prod_zero;
    fms_c_sat_s1 <= fms_c_sat;
  end

  // stage 2: product and aligned c
  wire [PROD_W-1:0] fms_prod = product_add(
      {fms_hh_s1, fms_ll_s1},
      {{HALF_W{1'b0}}, fms_hl_s1, {HALF_W{1'b0}}},
      {{HALF_W{1'b0}}, fms_lh_s1, {HALF_W{1'b0}}}
  );
  wire [2*WIN_W-1:0] fms_c_wide = {fms_c_mant_s1, {C_TOP{1'b0}}, {WIN_W{1'b0}}} >> fms_right_s1;
  wire [WIN_W-1:0] fms_c_kept = fms_c_gone_s1 ? {WIN_W{1'b0}} : fms_c_wide[2*WIN_W-1:WIN_W];
  wire fms_c_lost = fms_c_gone_s1 ? |fms_c_mant_s1 : |fms_c_wide[WIN_W-1:0];
  wire [WIN_W-1:0] fms_prod_win = fms_prod_zero_s1 ? {WIN_W{1'b0}} :
      fms_far_above_s1 ? {{(WIN_W - 1) {1'b0}}, 1'b1} :
      {{(WIN_W - PROD_W - GUARD_W) {1'b0}}, fms_prod, {GUARD_W{1'b0}}};

  reg [WIN_W-1:0] fms_cwin_s2;
  // The product window is stored inverted for a subtraction, so that stage 3
  // starts its adders without waiting on the signs. A zero product is always
  // added, which gives c either way and keeps the sign of an unknown product
  // out of the sum.
  wire fms_sub_s1 = !fms_prod_zero_s1 && (fms_prod_sign_s1 ^ fms_c_sign_s1);
  reg [SUM_W-1:0] fms_pext_s2;
  reg fms_sub_s2;
  reg signed [CALC_W-1:0] fms_ref_exp_s2;
  reg fms_prod_sign_s2;
  reg fms_c_sign_s2;
  reg fms_prod_sat_s2;
  reg fms_c_sat_s2;

  always @(posedge clk) begin
    fms_cwin_s2 <= {fms_c_kept[WIN_W-1:1], fms_c_kept[0] | fms_c_lost};
    fms_pext_s2 <= {fms_sub_s1, fms_prod_win ^ byte_spread(fms_sub_part_s1)};
    fms_sub_s2 <= fms_sub_s1;
    fms_ref_exp_s2 <= fms_ref_exp_s1;
    fms_prod_sign_s2 <= fms_prod_sign_s1;
    fms_c_sign_s2 <= fms_c_sign_s1;
    fms_prod_sat_s2 <= fms_prod_sat_s1;
    fms_c_sat_s2 <= fms_c_sat_s1;
  end

  // stage 3: add or subtract magnitudes
  // c + p, or for a subtraction c - p = c + ~p + 1 and p - c = ~(c + ~p)
  wire fms_sub = fms_sub_s2;
  wire [SUM_W-1:0] fms_c_ext = {1'b0, fms_cwin_s2};
  wire [SUM_W-1:0] fms_add_0 = select_add(fms_c_ext, fms_pext_s2, 1'b0);
  wire [SUM_W-1:0] fms_add_1 = select_add(fms_c_ext, fms_pext_s2, 1'b1);
  // c - p is negative exactly when the c window is the smaller
  wire fms_neg = window_less(fms_cwin_s2, ~fms_pext_s2[WIN_W-1:0]);

  reg [SUM_W-1:0] fms_mag_s3;
  reg fms_sign_s3;
  reg signed [CALC_W-1:0] fms_ref_exp_s3;
  reg fms_prod_sign_s3;
  reg fms_c_sign_s3;
  reg fms_prod_sat_s3;
  reg fms_c_sat_s3;

  always @(posedge clk) begin
    if (!fms_sub) begin
      fms_mag_s3 <= fms_add_0;
    end else if (fms_neg) begin
      fms_mag_s3 <= ~fms_add_0;
    end else begin
      fms_mag_s3 <= fms_add_1;
    end
    fms_sign_s3 <= (fms_sub && fms_neg) ? fms_prod_sign_s2 : fms_c_sign_s2;
    fms_ref_exp_s3 <= fms_ref_exp_s2;
    fms_prod_sign_s3 <= fms_prod_sign_s2;
    fms_c_sign_s3 <= fms_c_sign_s2;
    fms_prod_sat_s3 <= fms_prod_sat_s2;
    fms_c_sat_s3 <= fms_c_sat_s2;
  end

  // stage 4: normalize
  wire [NORM_W-1:0] fms_padded = {fms_mag_s3, {(NORM_W - SUM_W) {1'b0}}};
  wire [LZC_W-1:0] fms_lzc = leading_zeros(fms_padded);
  wire [NORM_W-1:0] fms_norm = fms_padded << fms_lzc;
  wire signed [CALC_W-1:0] fms_exp_norm = fms_ref_exp_s3 + $signed(
      {{(CALC_W - LZC_W) {1'b0}}, LZC_TOP}
  ) - $signed(
      {{(CALC_W - LZC_W) {1'b0}}, fms_lzc}
  ) - RESULT_OFFSET;

  reg [MANT_W-1:0] fms_mant_s4;
  reg fms_guard_s4;
  reg fms_sticky_s4;
  reg fms_zero_s4;
  reg fms_sign_s4;
  reg signed [CALC_W-1:0] fms_exp_s4;
  reg fms_special_s4;
  reg [UST_WIDE_W-1:0] fms_special_y_s4;

  always @(posedge clk) begin
    fms_mant_s4 <= fms_norm[NORM_W-1:NORM_W-MANT_W];
    fms_guard_s4 <= fms_norm[NORM_W-MANT_W-1];
    fms_sticky_s4 <= |fms_norm[NORM_W-MANT_W-2:0];
    fms_zero_s4 <= (fms_mag_s3 == {SUM_W{1'b0}});
    fms_sign_s4 <= fms_sign_s3;
    fms_exp_s4 <= fms_exp_norm;
    fms_special_s4 <= fms_prod_sat_s3 || fms_c_sat_s3;
    if (fms_c_sat_s3) begin
      fms_special_y_s4 <= {fms_c_sign_s3, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else if (fms_prod_sat_s3) begin
      fms_special_y_s4 <= {fms_prod_sign_s3, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else begin
      fms_special_y_s4 <= UST_WIDE_ZERO;
    end
  end

  // stage 5: round
  wire fms_round_up = fms_guard_s4 & (fms_sticky_s4 | fms_mant_s4[0]);
  wire [MANT_W:0] fms_mant_rnd = {1'b0, fms_mant_s4} + {{MANT_W{1'b0}}, fms_round_up};
  wire signed [CALC_W-1:0] fms_exp_rnd = fms_exp_s4 + $signed(
      {{(CALC_W - 1) {1'b0}}, fms_mant_rnd[MANT_W]}
  );

  reg [UST_WIDE_W-1:0] fms_y_s5;

  always @(posedge clk) begin
    if (fms_special_s4) begin
      fms_y_s5 <= fms_special_y_s4;
    end else if (fms_zero_s4 || fms_exp_rnd < EXP_MIN) begin
      fms_y_s5 <= UST_WIDE_ZERO;
    end else if (fms_exp_rnd > EXP_MAX) begin
      fms_y_s5 <= {fms_sign_s4, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};
    end else begin
      fms_y_s5 <= {fms_sign_s4, fms_exp_rnd[UST_EXP_W-1:0], fms_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end
  end

  assign y = fms_y_s5;

endmodule
