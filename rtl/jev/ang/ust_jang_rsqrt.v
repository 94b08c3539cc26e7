module ust_jang_rsqrt (
    clk,
    a,
    y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each copy of the result has a register of its own, for a result that drives several
  // multipliers. keep stops synthesis from merging the copies and sharing the multipliers'
  // operand logic behind one register.
  parameter COPIES = 1;

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam INDEX_W = 8;
  localparam T_W = UST_WIDE_FRAC_W + 1 - INDEX_W;
  localparam C0_W = 32;
  localparam C1_W = 23;
  localparam C2_W = 16;
  localparam EVAL_LAT = 5;
  localparam CALC_W = UST_EXP_W + 2;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam signed [CALC_W-1:0] BIAS = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] RESULT_BASE = UST_EXP_BIAS - 1;

  input clk;
  input [UST_WIDE_W-1:0] a;
  output [COPIES*UST_WIDE_W-1:0] y;

  integer stage;

  // operand fields
  wire rs_sign = a[SIGN_BIT];
  wire [UST_EXP_W-1:0] rs_exp = a[SIGN_BIT-1:EXP_LSB];
  wire [UST_WIDE_FRAC_W-1:0] rs_frac = a[EXP_LSB-1:0];
  wire rs_nonpos = rs_sign | (rs_exp == EXP_ZERO);
  wire rs_sat = (rs_exp == EXP_SAT);

  // x = M 2^(2k) with M in [1, 4), so 1/sqrt(x) = 1/sqrt(M) 2^-k
  wire signed [CALC_W-1:0] rs_unbiased = $signed({2'b00, rs_exp}) - BIAS;
  wire signed [CALC_W-1:0] rs_half = rs_unbiased >>> 1;
  wire [INDEX_W-1:0] rs_index = {~rs_exp[0], rs_frac[UST_WIDE_FRAC_W-1:T_W]};

  wire [C0_W-1:0] rs_c0;
  wire [C1_W-1:0] rs_c1;
  wire [C2_W-1:0] rs_c2;

  ust_fp_rsqrt_table u_table (
      .index(rs_index),
      .c0   (rs_c0),
      .c1   (rs_c1),
      .c2   (rs_c2)
  );

  // stage 1: table
  reg [C0_W-1:0] rs_c0_s1;
  reg [C1_W-1:0] rs_c1_s1;
  reg [C2_W-1:0] rs_c2_s1;
  reg [T_W-1:0] rs_t_s1;
  reg signed [CALC_W-1:0] rs_exp_s1;
  reg rs_nonpos_s1;
  reg rs_sat_s1;

  always @(posedge clk) begin
    rs_c0_s1 <= rs_c0;
    rs_c1_s1 <= rs_c1;
    rs_c2_s1 <= rs_c2;
    rs_t_s1 <= rs_frac[T_W-1:0];
    rs_exp_s1 <= RESULT_BASE - rs_half;
    rs_nonpos_s1 <= rs_nonpos;
    rs_sat_s1 <= rs_sat;
  end

  // stages 2 to 6: c0 + (c1 + c2 t) t
  wire [C0_W-1:0] rs_value_s6;

  ust_fp_quad #(
      .T_W(T_W)
  ) u_quad (
      .clk  (clk),
      .c0   (rs_c0_s1),
      .c1   (rs_c1_s1),
      .c2   (rs_c2_s1),
      .t    (rs_t_s1),
      .value(rs_value_s6)
  );

  reg signed [CALC_W-1:0] rs_exp_pipe[0:EVAL_LAT-1];
  reg [EVAL_LAT-1:0] rs_nonpos_pipe;
  reg [EVAL_LAT-1:0] rs_sat_pipe;

  always @(posedge clk) begin
    rs_exp_pipe[0] <= rs_exp_s1;
    for (stage = 1; stage < EVAL_LAT; stage = stage + 1) begin
      rs_exp_pipe[stage] <= rs_exp_pipe[stage-1];
    end
    rs_nonpos_pipe <= {rs_nonpos_pipe[EVAL_LAT-2:0], rs_nonpos_s1};
    rs_sat_pipe <= {rs_sat_pipe[EVAL_LAT-2:0], rs_sat_s1};
  end

  wire signed [CALC_W-1:0] rs_exp_s6 = rs_exp_pipe[EVAL_LAT-1];

  // stage 7: round; the table holds the value strictly inside (2^29, 2^30)
  wire [MANT_W-1:0] rs_mant = rs_value_s6[C0_W-3:C0_W-2-MANT_W];
  wire rs_guard = rs_value_s6[C0_W-3-MANT_W];
  wire rs_sticky = |rs_value_s6[C0_W-4-MANT_W:0];
  wire rs_round_up = rs_guard & (rs_sticky | rs_mant[0]);
  wire [MANT_W:0] rs_mant_rnd = {1'b0, rs_mant} + {{MANT_W{1'b0}}, rs_round_up};

  // the result exponent lies between 62 and 191, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CALC_W-1:0] rs_exp_rnd = rs_exp_s6 + $signed(
      {{(CALC_W - 1) {1'b0}}, rs_mant_rnd[MANT_W]}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire [UST_WIDE_W-1:0] rs_y = rs_nonpos_pipe[EVAL_LAT-1] ? UST_WIDE_SAT :
      rs_sat_pipe[EVAL_LAT-1] ? UST_WIDE_ZERO :
      {1'b0, rs_exp_rnd[UST_EXP_W-1:0], rs_mant_rnd[UST_WIDE_FRAC_W-1:0]};

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg [UST_WIDE_W-1:0] rs_y_s7;

      always @(posedge clk) begin
        rs_y_s7 <= rs_y;
      end

      assign y[copy*UST_WIDE_W+:UST_WIDE_W] = rs_y_s7;
    end
  endgenerate

endmodule
