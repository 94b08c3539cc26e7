module ust_jang (
    clk,
    rst_n,
    jctl_job_tau,
    jrot_gram_valid,
    jrot_gram_pair,
    jrot_gram_pad,
    jrot_gram_alpha,
    jrot_gram_beta,
    jrot_gram_gamma,
    jrot_norm_valid,
    jrot_norm_col,
    jrot_norm_alpha,
    jang_rot_valid,
    jang_rot_pair,
    jang_rot_apply,
    jang_rot_c,
    jang_rot_s,
    jang_rot_ratio,
    jang_sig_valid,
    jang_sig_col,
    jang_sig_sigma,
    jang_sig_inv
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  // cycles from a request to its result, and the points along the chain where each
  // part of it is taken
  localparam LAT = 37;
  localparam AT_D = 4;
  localparam AT_E = 9;
  localparam AT_GATE = 9;
  localparam AT_RATIO_IN = 8;
  localparam AT_RATIO = 23;
  localparam AT_R1 = 16;
  localparam AT_Y = 20;
  localparam AT_R2 = 27;
  localparam AT_CS = 31;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam [UST_EXP_W-1:0] EXP_ZERO = 0;
  localparam [UST_XEXP_W-1:0] REBIAS = UST_XEXP_BIAS - UST_EXP_BIAS;
  localparam [UST_XWIDE_W-1:0] XWIDE_ONE = {1'b0, 10'd511, {UST_WIDE_FRAC_W{1'b0}}};

  input clk;
  input rst_n;
  input [UST_WIDE_W-1:0] jctl_job_tau;
  input jrot_gram_valid;
  input [UST_JEV_PAIR_W-1:0] jrot_gram_pair;
  input jrot_gram_pad;
  input [UST_WIDE_W-1:0] jrot_gram_alpha;
  input [UST_WIDE_W-1:0] jrot_gram_beta;
  input [UST_CWIDE_W-1:0] jrot_gram_gamma;
  input jrot_norm_valid;
  input [UST_JEV_COL_W-1:0] jrot_norm_col;
  input [UST_WIDE_W-1:0] jrot_norm_alpha;
  output jang_rot_valid;
  output [UST_JEV_PAIR_W-1:0] jang_rot_pair;
  output jang_rot_apply;
  output [UST_WIDE_W-1:0] jang_rot_c;
  output [UST_CWIDE_W-1:0] jang_rot_s;
  output [UST_WIDE_W-1:0] jang_rot_ratio;
  output jang_sig_valid;
  output [UST_JEV_COL_W-1:0] jang_sig_col;
  output [UST_WIDE_W-1:0] jang_sig_sigma;
  output [UST_WIDE_W-1:0] jang_sig_inv;

  integer stage;

  // request kinds and tags
  reg [LAT-1:0] ang_rot_valid_pipe;
  reg [LAT-1:0] ang_sig_valid_pipe;
  reg [UST_JEV_COL_W-1:0] ang_tag_pipe[0:LAT-1];
  reg [LAT-1:0] ang_pad_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_rot_valid_pipe <= {LAT{1'b0}};
      ang_sig_valid_pipe <= {LAT{1'b0}};
    end else begin
      ang_rot_valid_pipe <= {ang_rot_valid_pipe[LAT-2:0], jrot_gram_valid};
      ang_sig_valid_pipe <= {ang_sig_valid_pipe[LAT-2:0], jrot_norm_valid};
    end
  end

  always @(posedge clk) begin
    ang_tag_pipe[0] <= jrot_norm_valid ? jrot_norm_col : {1'b0, jrot_gram_pair};
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      ang_tag_pipe[stage] <= ang_tag_pipe[stage-1];
    end
    ang_pad_pipe <= {ang_pad_pipe[LAT-2:0], jrot_gram_pad && jrot_gram_valid};
  end

  // d = beta - alpha at the extended exponent range, where it is never flushed
  function [UST_XWIDE_W-1:0] extended;
    input [UST_WIDE_W-1:0] value;
    begin
      if (value[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) begin
        extended = {UST_XWIDE_W{1'b0}};
      end else if (value[SIGN_BIT-1:EXP_LSB] == UST_EXP_SAT) begin
        extended = {value[SIGN_BIT], {UST_XEXP_W{1'b1}}, {UST_WIDE_FRAC_W{1'b0}}};
      end else begin
        extended = {
          value[SIGN_BIT], {2'b00, value[SIGN_BIT-1:EXP_LSB]} + REBIAS, value[EXP_LSB-1:0]
        };
      end
    end
  endfunction

  wire [UST_XWIDE_W-1:0] ang_d;

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_d (
      .clk(clk),
      .a  (extended(jrot_gram_beta)),
      .b  (extended({~jrot_gram_alpha[SIGN_BIT], jrot_gram_alpha[SIGN_BIT-1:0]})),
      .y  (ang_d)
  );

  reg [UST_CWIDE_W-1:0] ang_gamma_pipe[0:AT_D-1];

  always @(posedge clk) begin
    ang_gamma_pipe[0] <= jrot_gram_gamma;
    for (stage = 1; stage < AT_D; stage = stage + 1) begin
      ang_gamma_pipe[stage] <= ang_gamma_pipe[stage-1];
    end
  end

  // e = d^2 + 4 |gamma|^2 on d and gamma scaled together
  wire [ UST_WIDE_W-1:0] ang_e;
  wire [ UST_WIDE_W-1:0] ang_d_norm;
  wire [UST_CWIDE_W-1:0] ang_gamma_norm;

  ust_jang_sumsq u_sumsq (
      .clk       (clk),
      .d         (ang_d),
      .gamma     (ang_gamma_pipe[AT_D-1]),
      .e         (ang_e),
      .d_norm    (ang_d_norm),
      .gamma_norm(ang_gamma_norm)
  );

  // threshold test and the tiny-rotation rule
  wire [UST_XWIDE_W-1:0] ang_gamma_sq;
  wire [UST_XWIDE_W-1:0] ang_alpha_beta;
  wire ang_rotate;
  wire ang_tiny;

  ust_jang_gate u_gate (
      .clk       (clk),
      .alpha     (jrot_gram_alpha),
      .beta      (jrot_gram_beta),
      .gamma     (jrot_gram_gamma),
      .tau       (jctl_job_tau),
      .d         (ang_d),
      .gamma_sq  (ang_gamma_sq),
      .alpha_beta(ang_alpha_beta),
      .rotate    (ang_rotate),
      .tiny      (ang_tiny)
  );

  // ratio for a rotation request, sigma and 1/sigma for a norm request
  reg [UST_WIDE_W-1:0] ang_norm_alpha_pipe[0:AT_RATIO_IN-1];

  always @(posedge clk) begin
    ang_norm_alpha_pipe[0] <= jrot_norm_alpha;
    for (stage = 1; stage < AT_RATIO_IN; stage = stage + 1) begin
      ang_norm_alpha_pipe[stage] <= ang_norm_alpha_pipe[stage-1];
    end
  end

  wire [UST_WIDE_W-1:0] ang_norm_alpha = ang_norm_alpha_pipe[AT_RATIO_IN-1];
  wire [UST_EXP_W-1:0] ang_norm_exp = ang_norm_alpha[SIGN_BIT-1:EXP_LSB];
  wire ang_norm_zero = (ang_norm_exp == EXP_ZERO) || ang_norm_alpha[SIGN_BIT];
  wire [UST_XWIDE_W-1:0] ang_norm_x = ang_norm_zero ? {UST_XWIDE_W{1'b0}} :
      {1'b0, {2'b00, ang_norm_exp} + REBIAS, ang_norm_alpha[EXP_LSB-1:0]};
  wire ang_norm_at_ratio = ang_sig_valid_pipe[AT_RATIO_IN-1];
  wire [UST_WIDE_W-1:0] ang_ratio;
  wire [UST_WIDE_W-1:0] ang_inverse;

  ust_jang_ratio u_ratio (
      .clk    (clk),
      .x      (ang_norm_at_ratio ? ang_norm_x : ang_gamma_sq),
      .y      (ang_norm_at_ratio ? XWIDE_ONE : ang_alpha_beta),
      .ratio  (ang_ratio),
      .inverse(ang_inverse)
  );

  reg [UST_WIDE_W-1:0] ang_ratio_pipe  [0:LAT-AT_RATIO-1];
  reg [UST_WIDE_W-1:0] ang_inverse_pipe[0:LAT-AT_RATIO-1];

  always @(posedge clk) begin
    ang_ratio_pipe[0]   <= ang_pad_pipe[AT_RATIO-1] ? UST_WIDE_ZERO : ang_ratio;
    ang_inverse_pipe[0] <= ang_inverse;
    for (stage = 1; stage < LAT - AT_RATIO; stage = stage + 1) begin
      ang_ratio_pipe[stage]   <= ang_ratio_pipe[stage-1];
      ang_inverse_pipe[stage] <= ang_inverse_pipe[stage-1];
    end
  end

  // r1 = 1 / sqrt(e)
  wire [3*UST_WIDE_W-1:0] ang_r1;

  ust_jang_rsqrt #(
      .COPIES(3)
  ) u_r1 (
      .clk(clk),
      .a  (ang_e),
      .y  (ang_r1)
  );

  // y = 1 + |d| r1 and g = 2 gamma r1
  reg [ UST_WIDE_W-1:0] ang_d_norm_pipe[0:AT_R1-AT_E-1];
  reg [UST_CWIDE_W-1:0] ang_gamma2_pipe[0:AT_R1-AT_E-1];

  function [UST_WIDE_W-1:0] doubled;
    input [UST_WIDE_W-1:0] value;
    begin
      if (value[SIGN_BIT-1:EXP_LSB] == EXP_ZERO) begin
        doubled = UST_WIDE_ZERO;
      end else begin
        doubled = {value[SIGN_BIT], value[SIGN_BIT-1:EXP_LSB] + 8'd1, value[EXP_LSB-1:0]};
      end
    end
  endfunction

  always @(posedge clk) begin
    ang_d_norm_pipe[0] <= ang_d_norm;
    ang_gamma2_pipe[0] <= {
      doubled(ang_gamma_norm[UST_CWIDE_W-1:UST_WIDE_W]), doubled(ang_gamma_norm[UST_WIDE_W-1:0])
    };
    for (stage = 1; stage < AT_R1 - AT_E; stage = stage + 1) begin
      ang_d_norm_pipe[stage] <= ang_d_norm_pipe[stage-1];
      ang_gamma2_pipe[stage] <= ang_gamma2_pipe[stage-1];
    end
  end

  wire [UST_WIDE_W-1:0] ang_y;
  wire [UST_WIDE_W-1:0] ang_g_real;
  wire [UST_WIDE_W-1:0] ang_g_imag;

  ust_jang_onep u_y (
      .clk(clk),
      .a  (ang_d_norm_pipe[AT_R1-AT_E-1]),
      .b  (ang_r1[UST_WIDE_W-1:0]),
      .y  (ang_y)
  );

  ust_jev_mul u_g_real (
      .clk(clk),
      .a  (ang_gamma2_pipe[AT_R1-AT_E-1][UST_WIDE_W-1:0]),
      .b  (ang_r1[2*UST_WIDE_W-1:UST_WIDE_W]),
      .y  (ang_g_real)
  );

  ust_jev_mul u_g_imag (
      .clk(clk),
      .a  (ang_gamma2_pipe[AT_R1-AT_E-1][UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (ang_r1[3*UST_WIDE_W-1:2*UST_WIDE_W]),
      .y  (ang_g_imag)
  );

  // r2 = 1 / sqrt(2 y), then c = y r2 and s = g r2
  wire [3*UST_WIDE_W-1:0] ang_r2;

  ust_jang_rsqrt #(
      .COPIES(3)
  ) u_r2 (
      .clk(clk),
      .a  (doubled(ang_y)),
      .y  (ang_r2)
  );

  reg [ UST_WIDE_W-1:0] ang_y_pipe[0:AT_R2-AT_Y-1];
  reg [UST_CWIDE_W-1:0] ang_g_pipe[0:AT_R2-AT_Y-1];

  always @(posedge clk) begin
    ang_y_pipe[0] <= ang_y;
    ang_g_pipe[0] <= {ang_g_imag, ang_g_real};
    for (stage = 1; stage < AT_R2 - AT_Y; stage = stage + 1) begin
      ang_y_pipe[stage] <= ang_y_pipe[stage-1];
      ang_g_pipe[stage] <= ang_g_pipe[stage-1];
    end
  end

  wire [UST_WIDE_W-1:0] ang_c;
  wire [UST_WIDE_W-1:0] ang_s_real;
  wire [UST_WIDE_W-1:0] ang_s_imag;

  ust_jev_mul u_c (
      .clk(clk),
      .a  (ang_y_pipe[AT_R2-AT_Y-1]),
      .b  (ang_r2[UST_WIDE_W-1:0]),
      .y  (ang_c)
  );

  ust_jev_mul u_s_real (
      .clk(clk),
      .a  (ang_g_pipe[AT_R2-AT_Y-1][UST_WIDE_W-1:0]),
      .b  (ang_r2[2*UST_WIDE_W-1:UST_WIDE_W]),
      .y  (ang_s_real)
  );

  ust_jev_mul u_s_imag (
      .clk(clk),
      .a  (ang_g_pipe[AT_R2-AT_Y-1][UST_CWIDE_W-1:UST_WIDE_W]),
      .b  (ang_r2[3*UST_WIDE_W-1:2*UST_WIDE_W]),
      .y  (ang_s_imag)
  );

  // rules carried to the correction: identity, c of one, and the sign of d
  reg [AT_CS-AT_GATE-1:0] ang_identity_pipe;
  reg [AT_CS-AT_GATE-1:0] ang_tiny_pipe;
  reg [AT_CS-AT_D-1:0] ang_negative_pipe;
  reg [LAT-AT_GATE-1:0] ang_apply_pipe;

  wire ang_apply = ang_rotate && !ang_pad_pipe[AT_GATE-1];

  always @(posedge clk) begin
    ang_identity_pipe <= {ang_identity_pipe[AT_CS-AT_GATE-2:0], !ang_apply};
    ang_tiny_pipe <= {ang_tiny_pipe[AT_CS-AT_GATE-2:0], ang_tiny};
    ang_negative_pipe <= {ang_negative_pipe[AT_CS-AT_D-2:0], ang_d[UST_XWIDE_W-1]};
    ang_apply_pipe <= {ang_apply_pipe[LAT-AT_GATE-2:0], ang_apply};
  end

  // c^2 + |s|^2 brought to one
  wire [ UST_WIDE_W-1:0] ang_c_out;
  wire [UST_CWIDE_W-1:0] ang_s_out;

  ust_jang_fix u_fix (
      .clk     (clk),
      .c       (ang_c),
      .s       ({ang_s_imag, ang_s_real}),
      .identity(ang_identity_pipe[AT_CS-AT_GATE-1]),
      .unit_c  (ang_tiny_pipe[AT_CS-AT_GATE-1]),
      .negate  (ang_negative_pipe[AT_CS-AT_D-1]),
      .c_out   (ang_c_out),
      .s_out   (ang_s_out)
  );

  assign jang_rot_valid = ang_rot_valid_pipe[LAT-1];
  assign jang_rot_pair = ang_tag_pipe[LAT-1][UST_JEV_PAIR_W-1:0];
  assign jang_rot_apply = ang_apply_pipe[LAT-AT_GATE-1];
  assign jang_rot_c = ang_c_out;
  assign jang_rot_s = ang_s_out;
  assign jang_rot_ratio = ang_ratio_pipe[LAT-AT_RATIO-1];
  assign jang_sig_valid = ang_sig_valid_pipe[LAT-1];
  assign jang_sig_col = ang_tag_pipe[LAT-1];
  assign jang_sig_sigma = ang_ratio_pipe[LAT-AT_RATIO-1];
  assign jang_sig_inv = ang_inverse_pipe[LAT-AT_RATIO-1];

endmodule
