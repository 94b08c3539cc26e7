module ust_fp_recip_rsqrt (
    clk,
    a,
    r,
    q,
    q_next
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam INDEX_W = 8;
  localparam RSQRT_T_W = UST_WIDE_FRAC_W + 1 - INDEX_W;
  localparam RECIP_T_W = UST_WIDE_FRAC_W - INDEX_W;
  localparam C0_W = 32;
  localparam C1_W = 23;
  localparam C2_W = 16;
  localparam EVAL_LAT = 5;
  localparam CALC_W = UST_EXP_W + 2;
  localparam XCALC_W = UST_XEXP_W + 2;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] RSQRT_BASE = UST_EXP_BIAS - 1;
  localparam signed [XCALC_W-1:0] RECIP_BASE = UST_EXP_BIAS + UST_XEXP_BIAS - 1;
  localparam [UST_XWIDE_W-1:0] X_ZERO = {UST_XWIDE_W{1'b0}};
  localparam [UST_XWIDE_W-1:0] X_SAT = {1'b0, {UST_XEXP_W{1'b1}}, {UST_WIDE_FRAC_W{1'b0}}};

  input clk;
  input [UST_WIDE_W-1:0] a;
  output [UST_WIDE_W-1:0] r;
  output [UST_XWIDE_W-1:0] q;
  output [UST_XWIDE_W-1:0] q_next;

  integer stage;

  // operand fields
  wire [UST_EXP_W-1:0] rr_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_WIDE_FRAC_W-1:0] rr_frac = a[EXP_LSB-1:0];
  wire rr_nonpos = a[SIGN_BIT] | (rr_exp == EXP_ZERO);
  wire rr_sat = (rr_exp == EXP_SAT);

  // x = M 2^(2k) with M in [1, 4) for the root, x = m 2^e with m in [1, 2) for the reciprocal
  wire signed [CALC_W-1:0] rr_unbiased = $signed({2'b00, rr_exp}) - BIAS;
  wire signed [CALC_W-1:0] rr_half = rr_unbiased >>> 1;
  wire [INDEX_W-1:0] rr_rsqrt_index = {~rr_exp[0], rr_frac[UST_WIDE_FRAC_W-1:RSQRT_T_W]};
  wire [INDEX_W-1:0] rr_recip_index = rr_frac[UST_WIDE_FRAC_W-1:RECIP_T_W];

  wire [C0_W-1:0] rr_rsqrt_c0;
  wire [C1_W-1:0] rr_rsqrt_c1;
  wire [C2_W-1:0] rr_rsqrt_c2;
  wire [C0_W-1:0] rr_recip_c0;
  wire [C1_W-1:0] rr_recip_c1;
  wire [C2_W-1:0] rr_recip_c2;

  ust_fp_rsqrt_table u_rsqrt_table (
      .index(rr_rsqrt_index),
      .c0   (rr_rsqrt_c0),
      .c1   (rr_rsqrt_c1),
      .c2   (rr_rsqrt_c2)
  );

  ust_fp_recip_table u_recip_table (
      .index(rr_recip_index),
      .c0   (rr_recip_c0),
      .c1   (rr_recip_c1),
      .c2   (rr_recip_c2)
  );

  // stage 1: tables
  reg [C0_W-1:0] rr_rsqrt_c0_s1;
  reg [C1_W-1:0] rr_rsqrt_c1_s1;
  reg [C2_W-1:0] rr_rsqrt_c2_s1;
  reg [RSQRT_T_W-1:0] rr_rsqrt_t_s1;
  reg [C0_W-1:0] rr_recip_c0_s1;
  reg [C1_W-1:0] rr_recip_c1_s1;
  reg [C2_W-1:0] rr_recip_c2_s1;
  reg [RECIP_T_W-1:0] rr_recip_t_s1;
  reg signed [CALC_W-1:0] rr_rsqrt_exp_s1;
  reg signed [XCALC_W-1:0] rr_recip_exp_s1;
  reg rr_exact_s1;
  reg rr_nonpos_s1;
  reg rr_sat_s1;

  always @(posedge clk) begin
    rr_rsqrt_c0_s1 <= rr_rsqrt_c0;
    rr_rsqrt_c1_s1 <= rr_rsqrt_c1;
    rr_rsqrt_c2_s1 <= rr_rsqrt_c2;
    rr_rsqrt_t_s1 <= rr_frac[RSQRT_T_W-1:0];
    rr_recip_c0_s1 <= rr_recip_c0;
    rr_recip_c1_s1 <= rr_recip_c1;
    rr_recip_c2_s1 <= rr_recip_c2;
    rr_recip_t_s1 <= rr_frac[RECIP_T_W-1:0];
    rr_rsqrt_exp_s1 <= RSQRT_BASE - rr_half;
    rr_recip_exp_s1 <= RECIP_BASE - $signed({4'b0000, rr_exp});
    rr_exact_s1 <= (rr_frac == {UST_WIDE_FRAC_W{1'b0}});
    rr_nonpos_s1 <= rr_nonpos;
    rr_sat_s1 <= rr_sat;
  end

  // stages 2 to 6: the two quadratics
  wire [C0_W-1:0] rr_rsqrt_value;
  wire [C0_W-1:0] rr_recip_value;

  ust_fp_quad #(
      .T_W(RSQRT_T_W)
  ) u_rsqrt_quad (
      .clk  (clk),
      .c0   (rr_rsqrt_c0_s1),
      .c1   (rr_rsqrt_c1_s1),
      .c2   (rr_rsqrt_c2_s1),
      .t    (rr_rsqrt_t_s1),
      .value(rr_rsqrt_value)
  );

  ust_fp_quad #(
      .T_W(RECIP_T_W)
  ) u_recip_quad (
      .clk  (clk),
      .c0   (rr_recip_c0_s1),
      .c1   (rr_recip_c1_s1),
      .c2   (rr_recip_c2_s1),
      .t    (rr_recip_t_s1),
      .value(rr_recip_value)
  );

  reg signed [CALC_W-1:0] rr_rsqrt_exp_pipe[0:EVAL_LAT-1];
  reg signed [XCALC_W-1:0] rr_recip_exp_pipe[0:EVAL_LAT-1];
  reg [EVAL_LAT-1:0] rr_exact_pipe;
  reg [EVAL_LAT-1:0] rr_nonpos_pipe;
  reg [EVAL_LAT-1:0] rr_sat_pipe;

  always @(posedge clk) begin
    rr_rsqrt_exp_pipe[0] <= rr_rsqrt_exp_s1;
    rr_recip_exp_pipe[0] <= rr_recip_exp_s1;
    for (stage = 1; stage < EVAL_LAT; stage = stage + 1) begin
      rr_rsqrt_exp_pipe[stage] <= rr_rsqrt_exp_pipe[stage-1];
      rr_recip_exp_pipe[stage] <= rr_recip_exp_pipe[stage-1];
    end
    rr_exact_pipe  <= {rr_exact_pipe[EVAL_LAT-2:0], rr_exact_s1};
    rr_nonpos_pipe <= {rr_nonpos_pipe[EVAL_LAT-2:0], rr_nonpos_s1};
    rr_sat_pipe    <= {rr_sat_pipe[EVAL_LAT-2:0], rr_sat_s1};
  end

  wire signed [CALC_W-1:0] rr_rsqrt_exp_s6 = rr_rsqrt_exp_pipe[EVAL_LAT-1];
  wire signed [XCALC_W-1:0] rr_recip_exp_s6 = rr_recip_exp_pipe[EVAL_LAT-1];
  wire rr_exact_s6 = rr_exact_pipe[EVAL_LAT-1];
  wire rr_nonpos_s6 = rr_nonpos_pipe[EVAL_LAT-1];
  wire rr_sat_s6 = rr_sat_pipe[EVAL_LAT-1];

  // stage 7: round; the table generator holds both values strictly inside (2^29, 2^30)
  wire [MANT_W-1:0] rr_rsqrt_mant = rr_rsqrt_value[C0_W-3:C0_W-2-MANT_W];
  wire rr_rsqrt_guard = rr_rsqrt_value[C0_W-3-MANT_W];
  wire rr_rsqrt_sticky = |rr_rsqrt_value[C0_W-4-MANT_W:0];
  wire rr_rsqrt_up = rr_rsqrt_guard & (rr_rsqrt_sticky | rr_rsqrt_mant[0]);
  wire [MANT_W:0] rr_rsqrt_rnd = {1'b0, rr_rsqrt_mant} + {{MANT_W{1'b0}}, rr_rsqrt_up};
  // the root's exponent always lies between 62 and 191, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CALC_W-1:0] rr_rsqrt_exp = rr_rsqrt_exp_s6 + $signed(
      {{(CALC_W - 1) {1'b0}}, rr_rsqrt_rnd[MANT_W]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [MANT_W-1:0] rr_recip_mant = rr_recip_value[C0_W-3:C0_W-2-MANT_W];
  wire rr_recip_guard = rr_recip_value[C0_W-3-MANT_W];
  wire rr_recip_sticky = |rr_recip_value[C0_W-4-MANT_W:0];
  wire rr_recip_up = rr_recip_guard & (rr_recip_sticky | rr_recip_mant[0]);
  wire [MANT_W:0] rr_recip_rnd = {1'b0, rr_recip_mant} + {{MANT_W{1'b0}}, rr_recip_up};
  // The reciprocal takes the solver's wider exponent, so it lies between 383 and 637 and
  // never flushes. m = 1 is exact, 2^-e, one step above the table's exponent.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [XCALC_W-1:0] rr_recip_exp = rr_recip_exp_s6 + $signed(
      {{(XCALC_W - 1) {1'b0}}, rr_recip_rnd[MANT_W] | rr_exact_s6}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_WIDE_FRAC_W-1:0] rr_recip_frac = rr_exact_s6 ? {UST_WIDE_FRAC_W{1'b0}} :
      rr_recip_rnd[UST_WIDE_FRAC_W-1:0];

  // the reciprocal is also given a cycle ahead, for a user that registers its own copies
  reg [UST_XWIDE_W-1:0] rr_q_round;

  always @(*) begin
    if (rr_nonpos_s6) begin
      rr_q_round = X_SAT;
    end else if (rr_sat_s6) begin
      rr_q_round = X_ZERO;
    end else begin
      rr_q_round = {1'b0, rr_recip_exp[UST_XEXP_W-1:0], rr_recip_frac};
    end
  end

  reg [UST_WIDE_W-1:0] rr_r_s7;
  reg [UST_XWIDE_W-1:0] rr_q_s7;

  always @(posedge clk) begin
    if (rr_nonpos_s6) begin
      rr_r_s7 <= UST_WIDE_SAT;
    end else if (rr_sat_s6) begin
      rr_r_s7 <= UST_WIDE_ZERO;
    end else begin
      rr_r_s7 <= {1'b0, rr_rsqrt_exp[UST_EXP_W-1:0], rr_rsqrt_rnd[UST_WIDE_FRAC_W-1:0]};
    end
    rr_q_s7 <= rr_q_round;
  end

  assign r = rr_r_s7;
  assign q = rr_q_s7;
  assign q_next = rr_q_round;

endmodule
