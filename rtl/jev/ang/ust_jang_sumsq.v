module ust_jang_sumsq (
    clk,
    d,
    gamma,
    e,
    d_norm,
    gamma_norm
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam XSIGN_BIT = UST_XWIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam MANT_W = UST_WIDE_FRAC_W + 1;
  localparam PROD_W = 2 * MANT_W;
  localparam SHIFT_W = 6;
  localparam FIX_FRAC_W = 28;
  localparam SUM_W = FIX_FRAC_W + 6;
  localparam POS_W = 3;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_XEXP_W-1:0] XEXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_TOP = UST_EXP_BIAS;
  localparam [UST_XEXP_W-1:0] XEXP_TOP = UST_EXP_BIAS;
  localparam [UST_XEXP_W-1:0] REBIAS = UST_XEXP_BIAS - UST_EXP_BIAS;
  localparam [SHIFT_W-1:0] SHIFT_OUT = 63;

  input clk;
  input [UST_XWIDE_W-1:0] d;
  input [UST_CWIDE_W-1:0] gamma;
  output [UST_WIDE_W-1:0] e;
  output [UST_WIDE_W-1:0] d_norm;
  output [UST_CWIDE_W-1:0] gamma_norm;

  integer stage;

  // operand fields
  wire [UST_WIDE_W-1:0] ss_gr = gamma[UST_WIDE_W-1:0];
  wire [UST_WIDE_W-1:0] ss_gi = gamma[UST_CWIDE_W-1:UST_WIDE_W];
  // d comes at the extended exponent range, so a difference of tiny norms is not flushed
  wire [UST_EXP_W-1:0] ss_gr_wexp = ss_gr[SIGN_BIT-1:EXP_LSB];
  wire [UST_EXP_W-1:0] ss_gi_wexp = ss_gi[SIGN_BIT-1:EXP_LSB];
  wire [UST_XEXP_W-1:0] ss_d_exp = d[XSIGN_BIT-1:EXP_LSB];
  wire [UST_XEXP_W-1:0] ss_gr_exp = (ss_gr_wexp == EXP_ZERO) ? XEXP_ZERO :
      {2'b00, ss_gr_wexp} + REBIAS;
  wire [UST_XEXP_W-1:0] ss_gi_exp = (ss_gi_wexp == EXP_ZERO) ? XEXP_ZERO :
      {2'b00, ss_gi_wexp} + REBIAS;
  wire [MANT_W-1:0] ss_d_mant = {1'b1, d[EXP_LSB-1:0]};
  wire [MANT_W-1:0] ss_gr_mant = {1'b1, ss_gr[EXP_LSB-1:0]};
  wire [MANT_W-1:0] ss_gi_mant = {1'b1, ss_gi[EXP_LSB-1:0]};

  // common scale: the largest of d, Re gamma and Im gamma is brought to [1, 2)
  wire [UST_XEXP_W-1:0] ss_max_dg = (ss_d_exp >= ss_gr_exp) ? ss_d_exp : ss_gr_exp;
  wire [UST_XEXP_W-1:0] ss_max = (ss_max_dg >= ss_gi_exp) ? ss_max_dg : ss_gi_exp;
  wire [UST_XEXP_W-1:0] ss_d_rel = ss_max - ss_d_exp;
  wire [UST_XEXP_W-1:0] ss_gr_rel = ss_max - ss_gr_exp;
  wire [UST_XEXP_W-1:0] ss_gi_rel = ss_max - ss_gi_exp;

  // scaled operands; a part more than 2^126 below the largest becomes zero
  function [UST_WIDE_W-1:0] scaled;
    input sign;
    input [UST_XEXP_W-1:0] exp;
    input [UST_WIDE_FRAC_W-1:0] frac;
    input [UST_XEXP_W-1:0] rel;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [UST_XEXP_W-1:0] exp_new;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      exp_new = XEXP_TOP - rel;
      if (exp == XEXP_ZERO || rel >= XEXP_TOP) begin
        scaled = UST_WIDE_ZERO;
      end else begin
        scaled = {sign, exp_new[UST_EXP_W-1:0], frac};
      end
    end
  endfunction

  // right shift of a square into the fixed-point sum, 2^-28 at the lsb
  // a zero operand is shifted out of the sum rather than masked ahead of the multiplier
  function [SHIFT_W-1:0] square_shift;
    input zero;
    input [UST_XEXP_W-1:0] rel;
    input [SHIFT_W-1:0] base;
    begin
      if (zero || rel > 10'd22) begin
        square_shift = SHIFT_OUT;
      end else begin
        square_shift = base + {rel[SHIFT_W-2:0], 1'b0};
      end
    end
  endfunction

  // stages 1 and 2: squares
  wire [PROD_W-1:0] ss_d_square;
  wire [PROD_W-1:0] ss_gr_square;
  wire [PROD_W-1:0] ss_gi_square;

  ust_jang_mant_mul u_d_sq (
      .clk  (clk),
      .a    (ss_d_mant),
      .b    (ss_d_mant),
      .shift(6'd0),
      .p    (ss_d_square)
  );

  ust_jang_mant_mul u_gr_sq (
      .clk  (clk),
      .a    (ss_gr_mant),
      .b    (ss_gr_mant),
      .shift(6'd0),
      .p    (ss_gr_square)
  );

  ust_jang_mant_mul u_gi_sq (
      .clk  (clk),
      .a    (ss_gi_mant),
      .b    (ss_gi_mant),
      .shift(6'd0),
      .p    (ss_gi_square)
  );

  reg [SHIFT_W-1:0] ss_shift_pipe[0:1][0:2];

  always @(posedge clk) begin
    ss_shift_pipe[0][0] <= square_shift(ss_d_exp == XEXP_ZERO, ss_d_rel, 6'd18);
    ss_shift_pipe[0][1] <= square_shift(ss_gr_exp == XEXP_ZERO, ss_gr_rel, 6'd16);
    ss_shift_pipe[0][2] <= square_shift(ss_gi_exp == XEXP_ZERO, ss_gi_rel, 6'd16);
    for (stage = 0; stage < 3; stage = stage + 1) begin
      ss_shift_pipe[1][stage] <= ss_shift_pipe[0][stage];
    end
  end

  // Stage 3: each square shifted into the fixed-point sum with 2^-28 at the lsb. The shift has
  // a stage of its own, because behind the 48-bit add of the product it misses the clock.
  // The sum lies below 36, so the top bits of every term are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] ss_d_term = ss_d_square >> ss_shift_pipe[1][0];
  wire [PROD_W-1:0] ss_gr_term = ss_gr_square >> ss_shift_pipe[1][1];
  wire [PROD_W-1:0] ss_gi_term = ss_gi_square >> ss_shift_pipe[1][2];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ SUM_W-1:0] ss_d_term_s3;
  reg  [ SUM_W-1:0] ss_gr_term_s3;
  reg  [ SUM_W-1:0] ss_gi_term_s3;

  always @(posedge clk) begin
    ss_d_term_s3  <= ss_d_term[SUM_W-1:0];
    ss_gr_term_s3 <= ss_gr_term[SUM_W-1:0];
    ss_gi_term_s3 <= ss_gi_term[SUM_W-1:0];
  end

  // scaled operands
  reg [UST_WIDE_W-1:0] ss_d_norm_pipe[0:4];
  reg [UST_CWIDE_W-1:0] ss_gamma_norm_pipe[0:4];

  always @(posedge clk) begin
    ss_d_norm_pipe[0] <= scaled(d[XSIGN_BIT], ss_d_exp, d[EXP_LSB-1:0], ss_d_rel);
    ss_gamma_norm_pipe[0] <= {
      scaled(ss_gi[SIGN_BIT], ss_gi_exp, ss_gi[EXP_LSB-1:0], ss_gi_rel),
      scaled(ss_gr[SIGN_BIT], ss_gr_exp, ss_gr[EXP_LSB-1:0], ss_gr_rel)
    };
    for (stage = 1; stage < 5; stage = stage + 1) begin
      ss_d_norm_pipe[stage] <= ss_d_norm_pipe[stage-1];
      ss_gamma_norm_pipe[stage] <= ss_gamma_norm_pipe[stage-1];
    end
  end

  // stage 4: d^2 + 4 |gamma|^2, truncated below 2^-28
  reg [SUM_W-1:0] ss_sum_s4;

  always @(posedge clk) begin
    ss_sum_s4 <= ss_d_term_s3 + ss_gr_term_s3 + ss_gi_term_s3;
  end

  // stage 5: normalize and round; the sum lies in [1, 36) unless every operand is zero
  reg [POS_W-1:0] ss_top;

  always @(*) begin
    casez (ss_sum_s4[SUM_W-1:FIX_FRAC_W])
      6'b1?????: ss_top = 3'd5;
      6'b01????: ss_top = 3'd4;
      6'b001???: ss_top = 3'd3;
      6'b0001??: ss_top = 3'd2;
      6'b00001?: ss_top = 3'd1;
      default:   ss_top = 3'd0;
    endcase
  end

  wire [SUM_W-1:0] ss_aligned = ss_sum_s4 << (3'd5 - ss_top);
  wire [MANT_W-1:0] ss_mant = ss_aligned[SUM_W-1:SUM_W-MANT_W];
  wire ss_guard = ss_aligned[SUM_W-MANT_W-1];
  wire ss_sticky = |ss_aligned[SUM_W-MANT_W-2:0];
  wire ss_round_up = ss_guard & (ss_sticky | ss_mant[0]);
  wire [MANT_W:0] ss_mant_rnd = {1'b0, ss_mant} + {{MANT_W{1'b0}}, ss_round_up};
  wire [UST_EXP_W-1:0] ss_exp_rnd = EXP_TOP + {{(UST_EXP_W - POS_W) {1'b0}}, ss_top} +
      {{(UST_EXP_W - 1) {1'b0}}, ss_mant_rnd[MANT_W]};
  wire ss_zero = ~|ss_sum_s4[SUM_W-1:FIX_FRAC_W];

  reg [UST_WIDE_W-1:0] ss_e_s5;

  always @(posedge clk) begin
    if (ss_zero) begin
      ss_e_s5 <= UST_WIDE_ZERO;
    end else begin
      ss_e_s5 <= {1'b0, ss_exp_rnd, ss_mant_rnd[UST_WIDE_FRAC_W-1:0]};
    end
  end

  assign e = ss_e_s5;
  assign d_norm = ss_d_norm_pipe[4];
  assign gamma_norm = ss_gamma_norm_pipe[4];

endmodule
