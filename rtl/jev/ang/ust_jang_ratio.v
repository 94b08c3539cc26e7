module ust_jang_ratio (
    clk,
    x,
    y,
    ratio,
    inverse
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN_BIT = UST_XWIDE_W - 1;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam CALC_W = UST_XEXP_W + 2;
  localparam [UST_XEXP_W-1:0] XEXP_ZERO = 0;
  localparam [UST_EXP_W-1:0] EXP_ONE = UST_EXP_BIAS;
  localparam signed [CALC_W-1:0] XBIAS = UST_XEXP_BIAS;
  localparam signed [CALC_W-1:0] EXP_MAX = UST_EXP_SAT - 1;

  input clk;
  // both operands are never negative
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_XWIDE_W-1:0] x;
  input [UST_XWIDE_W-1:0] y;
  /* verilator lint_on UNUSEDSIGNAL */
  output [UST_WIDE_W-1:0] ratio;
  output [UST_WIDE_W-1:0] inverse;

  integer stage;

  // x = X 2^(2 kx) with X in [1, 4), and y likewise, so sqrt(x / y) = X rsqrt(X Y) 2^(kx - ky)
  wire [UST_XEXP_W-1:0] rt_x_exp = x[SIGN_BIT-1:EXP_LSB];
  wire [UST_XEXP_W-1:0] rt_y_exp = y[SIGN_BIT-1:EXP_LSB];
  wire signed [CALC_W-1:0] rt_x_unbiased = $signed({2'b00, rt_x_exp}) - XBIAS;
  wire signed [CALC_W-1:0] rt_y_unbiased = $signed({2'b00, rt_y_exp}) - XBIAS;
  wire rt_zero = (rt_x_exp == XEXP_ZERO) || (rt_y_exp == XEXP_ZERO);

  // stage 1: scale
  reg [UST_WIDE_W-1:0] rt_x_s1;
  reg [UST_WIDE_W-1:0] rt_y_s1;
  reg signed [CALC_W-1:0] rt_k_s1;
  reg signed [CALC_W-1:0] rt_kx_s1;
  reg rt_zero_s1;

  always @(posedge clk) begin
    rt_x_s1 <= {1'b0, EXP_ONE + {7'd0, rt_x_unbiased[0]}, x[EXP_LSB-1:0]};
    rt_y_s1 <= {1'b0, EXP_ONE + {7'd0, rt_y_unbiased[0]}, y[EXP_LSB-1:0]};
    rt_k_s1 <= (rt_x_unbiased >>> 1) - (rt_y_unbiased >>> 1);
    rt_kx_s1 <= rt_x_unbiased >>> 1;
    rt_zero_s1 <= rt_zero;
  end

  // stages 2 to 4: X Y
  wire [UST_WIDE_W-1:0] rt_xy;

  ust_fp_mul u_xy (
      .clk(clk),
      .a  (rt_x_s1),
      .b  (rt_y_s1),
      .y  (rt_xy)
  );

  // stages 5 to 11: rsqrt(X Y)
  wire [UST_WIDE_W-1:0] rt_root;

  ust_jang_rsqrt u_rsqrt (
      .clk(clk),
      .a  (rt_xy),
      .y  (rt_root)
  );

  // stages 12 to 14: X rsqrt(X Y)
  reg [UST_WIDE_W-1:0] rt_x_pipe[0:9];
  reg signed [CALC_W-1:0] rt_k_pipe[0:12];
  reg signed [CALC_W-1:0] rt_kx_pipe[0:12];
  reg [12:0] rt_zero_pipe;
  reg [UST_WIDE_W-1:0] rt_root_pipe[0:2];

  always @(posedge clk) begin
    rt_x_pipe[0] <= rt_x_s1;
    for (stage = 1; stage < 10; stage = stage + 1) begin
      rt_x_pipe[stage] <= rt_x_pipe[stage-1];
    end
    rt_k_pipe[0]  <= rt_k_s1;
    rt_kx_pipe[0] <= rt_kx_s1;
    for (stage = 1; stage < 13; stage = stage + 1) begin
      rt_k_pipe[stage]  <= rt_k_pipe[stage-1];
      rt_kx_pipe[stage] <= rt_kx_pipe[stage-1];
    end
    rt_zero_pipe <= {rt_zero_pipe[11:0], rt_zero_s1};
    rt_root_pipe[0] <= rt_root;
    rt_root_pipe[1] <= rt_root_pipe[0];
    rt_root_pipe[2] <= rt_root_pipe[1];
  end

  wire [UST_WIDE_W-1:0] rt_scaled;

  ust_fp_mul u_scaled (
      .clk(clk),
      .a  (rt_x_pipe[9]),
      .b  (rt_root),
      .y  (rt_scaled)
  );

  // stage 15: exponent adjust, with flush and saturation
  function [UST_WIDE_W-1:0] adjusted;
    /* verilator lint_off UNUSEDSIGNAL */
    input [UST_WIDE_W-1:0] value;
    /* verilator lint_on UNUSEDSIGNAL */
    input signed [CALC_W-1:0] k;
    reg signed [CALC_W-1:0] exp_new;
    begin
      exp_new = $signed({4'd0, value[UST_WIDE_W-2:UST_WIDE_FRAC_W]}) + k;
      if (value[UST_WIDE_W-2:UST_WIDE_FRAC_W] == 0 || exp_new < 1) begin
        adjusted = UST_WIDE_ZERO;
      end else if (exp_new > EXP_MAX) begin
        adjusted = UST_WIDE_SAT;
      end else begin
        adjusted = {1'b0, exp_new[UST_EXP_W-1:0], value[UST_WIDE_FRAC_W-1:0]};
      end
    end
  endfunction

  reg [UST_WIDE_W-1:0] rt_ratio_s15;
  reg [UST_WIDE_W-1:0] rt_inverse_s15;

  always @(posedge clk) begin
    if (rt_zero_pipe[12]) begin
      rt_ratio_s15   <= UST_WIDE_ZERO;
      rt_inverse_s15 <= UST_WIDE_ZERO;
    end else begin
      rt_ratio_s15   <= adjusted(rt_scaled, rt_k_pipe[12]);
      rt_inverse_s15 <= adjusted(rt_root_pipe[2], -rt_kx_pipe[12]);
    end
  end

  assign ratio   = rt_ratio_s15;
  assign inverse = rt_inverse_s15;

endmodule
