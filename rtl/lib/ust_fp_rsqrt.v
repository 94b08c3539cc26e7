module ust_fp_rsqrt (
    clk,
    a,
    y
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The search's sums of squares take the extended exponent (UST_XEXP_W). The result keeps the
  // operand's format, whose range holds every root.
  parameter EXP_W = UST_EXP_W;

  localparam WORD_W = 1 + EXP_W + UST_WIDE_FRAC_W;
  localparam SIGN_BIT = WORD_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam INDEX_W = 8;
  localparam T_W = UST_WIDE_FRAC_W + 1 - INDEX_W;
  localparam C0_W = 32;
  localparam C1_W = 23;
  localparam C2_W = 16;
  localparam EVAL_LAT = 5;
  localparam DELAY = UST_RSQRT_LAT - 7;
  localparam CALC_W = EXP_W + 2;
  localparam [EXP_W-1:0] EXP_ZERO = 0;
  localparam [EXP_W-1:0] EXP_SAT = {EXP_W{1'b1}};
  localparam signed [CALC_W-1:0] BIAS = (1 << (EXP_W - 1)) - 1;
  localparam signed [CALC_W-1:0] RESULT_BASE = BIAS - 1;
  localparam [WORD_W-1:0] Y_ZERO = {WORD_W{1'b0}};
  localparam [WORD_W-1:0] Y_SAT = {1'b0, EXP_SAT, {UST_WIDE_FRAC_W{1'b0}}};

  input clk;
  input [WORD_W-1:0] a;
  output [WORD_W-1:0] y;

  integer stage;

  // operand fields
  wire rsqrt_sign = a[SIGN_BIT];
  wire [EXP_W-1:0] rsqrt_exp = a[SIGN_BIT-1:EXP_LSB];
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
  reg [C1_W-1:0] rsqrt_c1_s1;
  reg [C2_W-1:0] rsqrt_c2_s1;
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

  // stages 2 to 6: c0 + (c1 + c2 t) t
  wire [C0_W-1:0] rsqrt_value_s6;

  ust_fp_quad #(
      .T_W(T_W)
  ) u_quad (
      .clk  (clk),
      .c0   (rsqrt_c0_s1),
      .c1   (rsqrt_c1_s1),
      .c2   (rsqrt_c2_s1),
      .t    (rsqrt_t_s1),
      .value(rsqrt_value_s6)
  );

  reg signed [CALC_W-1:0] rsqrt_exp_pipe[0:EVAL_LAT-1];
  reg [EVAL_LAT-1:0] rsqrt_nonpos_pipe;
  reg [EVAL_LAT-1:0] rsqrt_sat_pipe;

  always @(posedge clk) begin
    rsqrt_exp_pipe[0] <= rsqrt_exp_s1;
    for (stage = 1; stage < EVAL_LAT; stage = stage + 1) begin
      rsqrt_exp_pipe[stage] <= rsqrt_exp_pipe[stage-1];
    end
    rsqrt_nonpos_pipe <= {rsqrt_nonpos_pipe[EVAL_LAT-2:0], rsqrt_nonpos_s1};
    rsqrt_sat_pipe <= {rsqrt_sat_pipe[EVAL_LAT-2:0], rsqrt_sat_s1};
  end

  wire signed [CALC_W-1:0] rsqrt_exp_s6 = rsqrt_exp_pipe[EVAL_LAT-1];
  wire rsqrt_nonpos_s6 = rsqrt_nonpos_pipe[EVAL_LAT-1];
  wire rsqrt_sat_s6 = rsqrt_sat_pipe[EVAL_LAT-1];

  // stage 7: round; the table generator holds the value strictly inside (2^29, 2^30)
  wire [MANT_W-1:0] rsqrt_mant = rsqrt_value_s6[C0_W-3:C0_W-2-MANT_W];
  wire rsqrt_guard = rsqrt_value_s6[C0_W-3-MANT_W];
  wire rsqrt_sticky = |rsqrt_value_s6[C0_W-4-MANT_W:0];
  wire signed [CALC_W-1:0] rsqrt_exp_norm = rsqrt_exp_s6;

  wire rsqrt_round_up = rsqrt_guard & (rsqrt_sticky | rsqrt_mant[0]);
  wire [MANT_W:0] rsqrt_mant_rnd = {1'b0, rsqrt_mant} + {{MANT_W{1'b0}}, rsqrt_round_up};
  // the result exponent stays well inside the format (62 to 191 for the wide one), so its top
  // bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CALC_W-1:0] rsqrt_exp_rnd = rsqrt_exp_norm + $signed(
      {{(CALC_W - 1) {1'b0}}, rsqrt_mant_rnd[MANT_W]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg [WORD_W-1:0] rsqrt_y_s7;

  always @(posedge clk) begin
    if (rsqrt_nonpos_s6) begin
      rsqrt_y_s7 <= Y_SAT;
    end else if (rsqrt_sat_s6) begin
      rsqrt_y_s7 <= Y_ZERO;
    end else begin
      rsqrt_y_s7 <= {1'b0, rsqrt_exp_rnd[EXP_W-1:0], rsqrt_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end
  end

  // output delay to the fixed latency
  reg [WORD_W-1:0] rsqrt_delay[0:DELAY-1];

  always @(posedge clk) begin
    rsqrt_delay[0] <= rsqrt_y_s7;
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      rsqrt_delay[stage] <= rsqrt_delay[stage-1];
    end
  end

  assign y = rsqrt_delay[DELAY-1];

endmodule
