module ust_pwr (
    clk,
    rst_n,
    ctl_job_p,
    ctl_job_rounds,
    ctl_pwr_start,
    pwr_done,
    pwr_mu,
    pwr_mu0_infeasible,
    pwr_search_fail,
    pwr_x_slot,
    ctl_pwr_scale_start,
    ctl_pwr_scale_force,
    mac_pv,
    pwr_scale_done,
    pwr_scale_run,
    pwr_scale,
    pwr_scale_second,
    pwr_scale_split,
    pwr_chol_start,
    pwr_chol_slot,
    pwr_chol_mu,
    pwr_d_shift,
    chol_ready,
    chol_done,
    chol_done_slot,
    chol_ynorm,
    chol_xnorm,
    chol_infeasible,
    chol_pivot_fail,
    chol_min_diag,
    chol_trace,
    chol_max_diag,
    chol_dnorm
);

  /* verilator lint_off UNUSEDPARAM */
  // only a few of the shared constants are used here
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = UST_WIDE_W;
  localparam XW = UST_XWIDE_W;
  localparam XE_W = UST_XEXP_W;
  localparam FRAC_W = UST_WIDE_FRAC_W;
  localparam SLOT_W = UST_SLOT_W;
  localparam SLOTS = UST_SLOTS;

  // extended exponent fields of the wide range and of the scalar constants
  localparam [XE_W-1:0] XE_REBIAS = UST_XEXP_BIAS - UST_EXP_BIAS;
  localparam [XE_W-1:0] XE_WIDE_MIN = UST_XEXP_BIAS - UST_EXP_BIAS + 1;
  localparam [XE_W-1:0] XE_WIDE_MAX = UST_XEXP_BIAS + UST_EXP_BIAS;
  localparam [XE_W-1:0] XE_SAT = {XE_W{1'b1}};
  localparam [XE_W-1:0] XE_ONE = UST_XEXP_BIAS;
  localparam [XE_W-1:0] XE_TWO = UST_XEXP_BIAS + 1;
  localparam [XW-1:0] C_ONE = {1'b0, XE_ONE, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_QUARTER = {1'b0, 10'd509, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_HALF = {1'b0, 10'd510, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_NEG_ONE = {1'b1, 10'd511, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_2P16 = {1'b0, 10'd527, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_2M13 = {1'b0, 10'd498, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_2M14 = {1'b0, 10'd497, {FRAC_W{1'b0}}};
  localparam [XW-1:0] C_2M24 = {1'b0, 10'd487, {FRAC_W{1'b0}}};

  // bound and scale operations, lowest index first where two want one unit
  localparam OP_W = 5;
  localparam OPS = 21;
  localparam [OP_W-1:0] OP_P16 = 5'd0;
  localparam [OP_W-1:0] OP_RP = 5'd1;
  localparam [OP_W-1:0] OP_INVP = 5'd2;
  localparam [OP_W-1:0] OP_DQ = 5'd3;
  localparam [OP_W-1:0] OP_HI1 = 5'd4;
  localparam [OP_W-1:0] OP_RATIO = 5'd5;
  localparam [OP_W-1:0] OP_RR = 5'd6;
  localparam [OP_W-1:0] OP_SQ = 5'd7;
  localparam [OP_W-1:0] OP_SUB1 = 5'd8;
  localparam [OP_W-1:0] OP_HI2 = 5'd9;
  localparam [OP_W-1:0] OP_DIFF = 5'd10;
  localparam [OP_W-1:0] OP_RX = 5'd11;
  localparam [OP_W-1:0] OP_RX2 = 5'd12;
  localparam [OP_W-1:0] OP_TAN = 5'd13;
  localparam [OP_W-1:0] OP_LO = 5'd14;
  localparam [OP_W-1:0] OP_RAISE = 5'd15;
  localparam [OP_W-1:0] OP_LOF = 5'd16;
  localparam [OP_W-1:0] OP_SCR = 5'd17;
  localparam [OP_W-1:0] OP_SCRP = 5'd18;
  localparam [OP_W-1:0] OP_SCX = 5'd19;
  localparam [OP_W-1:0] OP_SCS = 5'd20;

  localparam [OPS-1:0] ADD_OPS = (1 << OP_SUB1) | (1 << OP_DIFF);
  localparam [OPS-1:0] RSQ_OPS = (1 << OP_RP) | (1 << OP_RR) | (1 << OP_RX) | (1 << OP_SCR) |
      (1 << OP_SCRP);
  localparam [OPS-1:0] MUL_OPS = ~(ADD_OPS | RSQ_OPS);

  // evaluation of p, from chol_done to the result
  localparam EV_LAT = UST_MUL_LAT + UST_ADD_LAT + 1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ARITH = 4'd1;
  localparam [3:0] ST_SCALE = 4'd2;
  localparam [3:0] ST_PROBE0 = 4'd3;
  localparam [3:0] ST_PROBE0_WAIT = 4'd4;
  localparam [3:0] ST_CLAMP = 4'd5;
  localparam [3:0] ST_SPLIT = 4'd6;
  localparam [3:0] ST_PLACE = 4'd7;
  localparam [3:0] ST_ROUND = 4'd8;
  localparam [3:0] ST_DECIDE = 4'd9;
  localparam [3:0] ST_FINAL = 4'd10;
  localparam [3:0] ST_FINAL_WAIT = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;
  localparam [3:0] ST_SCALE_DONE = 4'd13;
  localparam [3:0] ST_REPEAT = 4'd14;

  input clk;
  input rst_n;
  input [W-1:0] ctl_job_p;
  input [3:0] ctl_job_rounds;
  input ctl_pwr_start;
  output reg pwr_done;
  output reg [W-1:0] pwr_mu;
  output reg pwr_mu0_infeasible;
  output reg pwr_search_fail;
  output reg [SLOT_W-1:0] pwr_x_slot;
  input ctl_pwr_scale_start;
  input ctl_pwr_scale_force;
  input [XW-1:0] mac_pv;
  output reg pwr_scale_done;
  output reg pwr_scale_run;
  output reg [W-1:0] pwr_scale;
  output reg [W-1:0] pwr_scale_second;
  output reg pwr_scale_split;
  output pwr_chol_start;
  output [SLOT_W-1:0] pwr_chol_slot;
  output [W-1:0] pwr_chol_mu;
  output reg signed [9:0] pwr_d_shift;
  input chol_ready;
  input chol_done;
  input [SLOT_W-1:0] chol_done_slot;
  input [XW-1:0] chol_ynorm;
  input [XW-1:0] chol_xnorm;
  input chol_infeasible;
  input chol_pivot_fail;
  input [W-1:0] chol_min_diag;
  input [XW-1:0] chol_trace;
  input [W-1:0] chol_max_diag;
  input [XW-1:0] chol_dnorm;

  // a < b on wide patterns, zero of either sign equal to zero
  function wide_lt;
    input [W-1:0] a;
    input [W-1:0] b;
    reg a_zero;
    reg b_zero;
    reg a_neg;
    reg b_neg;
    reg [W-2:0] a_mag;
    reg [W-2:0] b_mag;
    begin
      a_zero = (a[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
      b_zero = (b[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
      a_neg  = a[W-1] & ~a_zero;
      b_neg  = b[W-1] & ~b_zero;
      a_mag  = a_zero ? {(W - 1) {1'b0}} : a[W-2:0];
      b_mag  = b_zero ? {(W - 1) {1'b0}} : b[W-2:0];
      if (a_neg != b_neg) wide_lt = a_neg;
      else if (a_neg) wide_lt = (a_mag > b_mag);
      else wide_lt = (a_mag < b_mag);
    end
  endfunction

  // a < b on extended patterns, as wide_lt
  function ext_lt;
    input [XW-1:0] a;
    input [XW-1:0] b;
    reg a_zero;
    reg b_zero;
    reg a_neg;
    reg b_neg;
    reg [XW-2:0] a_mag;
    reg [XW-2:0] b_mag;
    begin
      a_zero = (a[XW-2:FRAC_W] == {XE_W{1'b0}});
      b_zero = (b[XW-2:FRAC_W] == {XE_W{1'b0}});
      a_neg  = a[XW-1] & ~a_zero;
      b_neg  = b[XW-1] & ~b_zero;
      a_mag  = a_zero ? {(XW - 1) {1'b0}} : a[XW-2:0];
      b_mag  = b_zero ? {(XW - 1) {1'b0}} : b[XW-2:0];
      if (a_neg != b_neg) ext_lt = a_neg;
      else if (a_neg) ext_lt = (a_mag > b_mag);
      else ext_lt = (a_mag < b_mag);
    end
  endfunction

  function ext_pos;
    input [XW-1:0] x;
    begin
      ext_pos = ~x[XW-1] & (x[XW-2:FRAC_W] != {XE_W{1'b0}});
    end
  endfunction

  // magnitude above the largest finite wide value, which counts as saturated
  function ext_over;
    input [XE_W-1:0] exponent;
    begin
      ext_over = (exponent > XE_WIDE_MAX);
    end
  endfunction

  // exponent field of a wide value at the extended range, zero and saturation kept
  function [XE_W-1:0] widen_exp;
    input [UST_EXP_W-1:0] exponent;
    begin
      if (exponent == {UST_EXP_W{1'b0}}) widen_exp = {XE_W{1'b0}};
      else if (exponent == {UST_EXP_W{1'b1}}) widen_exp = XE_SAT;
      else widen_exp = {2'b00, exponent} + XE_REBIAS;
    end
  endfunction

  // exact, and canonical for zero and saturation
  function [XW-1:0] widen;
    input [W-1:0] x;
    reg zero;
    reg special;
    begin
      zero = (x[W-2:FRAC_W] == {UST_EXP_W{1'b0}});
      special = zero || (x[W-2:FRAC_W] == {UST_EXP_W{1'b1}});
      widen = {x[W-1] & ~zero, widen_exp(x[W-2:FRAC_W]), special ? {FRAC_W{1'b0}} : x[FRAC_W-1:0]};
    end
  endfunction

  // the fraction is kept, so a value inside the wide range converts exactly, one below it gives +0
  // and one above it saturates
  function [W-1:0] narrow;
    input [XW-1:0] x;
    reg [XE_W-1:0] exponent;
    begin
      exponent = x[XW-2:FRAC_W];
      if (exponent < XE_WIDE_MIN) narrow = {W{1'b0}};
      else if (exponent > XE_WIDE_MAX) narrow = {x[XW-1], {UST_EXP_W{1'b1}}, {FRAC_W{1'b0}}};
      else narrow = {x[XW-1], exponent[UST_EXP_W-1:0] - XE_REBIAS[UST_EXP_W-1:0], x[FRAC_W-1:0]};
    end
  endfunction

  // a power of two from its biased wide exponent, +0 below the wide range
  function [W-1:0] pow2_wide;
    input signed [XE_W:0] biased;
    begin
      if (biased < 1) pow2_wide = {W{1'b0}};
      else pow2_wide = {1'b0, biased[UST_EXP_W-1:0], {FRAC_W{1'b0}}};
    end
  endfunction

  // q-th of three probe slots, stepping over the incumbent
  function [SLOT_W-1:0] probe_slot;
    input [1:0] index;
    input inc_valid;
    input [SLOT_W-1:0] inc;
    begin
      if (inc_valid && index >= inc) probe_slot = index + 1'b1;
      else probe_slot = index;
    end
  endfunction

  // lowest operation of a mask
  function [OP_W-1:0] first_op;
    input [OPS-1:0] ready;
    integer index;
    begin
      first_op = {OP_W{1'b0}};
      for (index = OPS - 1; index >= 0; index = index - 1) begin
        if (ready[index]) first_op = index[OP_W-1:0];
      end
    end
  endfunction

  localparam [SLOT_W-1:0] SPARE_SLOT = {SLOT_W{1'b1}};

  // The search compares with P 2^2c, c = -floor(e_P / 2), which keeps P's fraction and the
  // parity of its exponent. A V formed from the search's X carries 2^c, removed with 2^-c.
  wire signed [UST_EXP_W:0] job_p_unbiased = $signed({1'b0, ctl_job_p[W-2:FRAC_W]}) - UST_EXP_BIAS;
  wire signed [UST_EXP_W:0] job_p_half = job_p_unbiased >>> 1;
  wire [XW-1:0] job_p_search = {1'b0, job_p_unbiased[0] ? XE_TWO : XE_ONE, ctl_job_p[FRAC_W-1:0]};
  // 2^-c lies between 2^-63 and 2^63, so the top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [UST_EXP_W:0] job_unscale_exp = job_p_half + UST_EXP_BIAS;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [3:0] pwr_state;
  reg [3:0] pwr_round;
  reg pwr_scale_go;
  reg pwr_mu_zero;
  reg pwr_v_scaled;
  reg pwr_repeat;

  // scalars, at the extended range
  reg [XW-1:0] pwr_job_p;
  reg [XW-1:0] pwr_p0;
  reg [XW-1:0] pwr_x0;
  reg [XW-1:0] pwr_trace;
  reg [XW-1:0] pwr_max_diag;
  reg [XW-1:0] pwr_min_diag;
  reg [XW-1:0] pwr_dnorm;
  reg [XW-1:0] pwr_pv;
  reg [XW-1:0] pwr_p_tiny;
  reg [W-1:0] pwr_unscale;
  reg [W-1:0] pwr_unscale_second;
  reg pwr_unscale_split;
  reg pwr_feas0;
  reg pwr_pivot0;

  // bracket on wide patterns
  reg [W-1:0] pwr_lo;
  reg [W-1:0] pwr_hi;
  reg pwr_hi_initial;
  reg pwr_inc_valid;
  reg [W+1:0] pwr_span;
  reg [W-1:0] pwr_span_next[0:3];
  reg [W-1:0] pwr_probe_mu[1:3];
  reg [SLOT_W-1:0] pwr_probe_slot[1:3];
  reg [1:0] pwr_issued;

  // probe slots
  reg [W-1:0] slot_mu[0:SLOTS-1];
  reg [XW-1:0] slot_ynorm[0:SLOTS-1];
  reg [SLOTS-1:0] slot_inf;
  reg [SLOTS-1:0] slot_eval;
  reg [SLOTS-1:0] slot_ok;

  // bound and scale operations in flight
  reg op_search;
  reg op_probe0;
  reg op_scale;
  reg [OPS-1:0] op_issued;
  reg [OPS-1:0] op_done;
  reg [XW-1:0] op_y[0:OPS-1];
  wire [XW-1:0] pwr_p16 = op_y[OP_P16];
  wire op_tangent = (pwr_state == ST_ARITH) && pwr_feas0;

  reg [OPS-1:0] op_want;

  always @(*) begin
    op_want = {OPS{1'b0}};
    op_want[OP_P16] = op_search;
    op_want[OP_RP] = op_search;
    op_want[OP_INVP] = op_done[OP_RP];
    op_want[OP_DQ] = op_probe0 && op_done[OP_INVP];
    op_want[OP_HI1] = op_done[OP_DQ];
    op_want[OP_RATIO] = op_tangent && op_done[OP_INVP];
    op_want[OP_RR] = op_done[OP_RATIO];
    op_want[OP_SQ] = op_done[OP_RR];
    op_want[OP_SUB1] = op_done[OP_SQ];
    op_want[OP_HI2] = op_done[OP_SUB1];
    op_want[OP_DIFF] = op_tangent;
    op_want[OP_RX] = op_probe0;
    op_want[OP_RX2] = op_done[OP_RX];
    op_want[OP_TAN] = op_done[OP_DIFF] && op_done[OP_RX2];
    op_want[OP_LO] = op_done[OP_TAN];
    op_want[OP_RAISE] = op_probe0;
    op_want[OP_LOF] = op_probe0;
    op_want[OP_SCR] = op_scale;
    op_want[OP_SCRP] = op_scale;
    op_want[OP_SCX] = op_done[OP_SCRP];
    op_want[OP_SCS] = op_done[OP_SCX] && op_done[OP_SCR];
  end

  wire [OPS-1:0] op_ready = op_want & ~op_issued;
  wire [OPS-1:0] mul_ready = op_ready & MUL_OPS;
  wire [OPS-1:0] add_ready = op_ready & ADD_OPS;
  wire [OPS-1:0] rsq_ready = op_ready & RSQ_OPS;
  wire mul_issue = |mul_ready;
  wire add_issue = |add_ready;
  wire rsq_issue = |rsq_ready;
  wire [OP_W-1:0] mul_op = first_op(mul_ready);
  wire [OP_W-1:0] add_op = first_op(add_ready);
  wire [OP_W-1:0] rsq_op = first_op(rsq_ready);

  wire bounds_ready = op_done[OP_HI1] && (pwr_feas0 ? (op_done[OP_HI2] && op_done[OP_LO]) :
      (op_done[OP_RAISE] && op_done[OP_LOF]));

  // operands
  reg [XW-1:0] mul_a;
  reg [XW-1:0] mul_b;
  reg [XW-1:0] add_a;
  reg [XW-1:0] add_b;
  reg [XW-1:0] rsq_a;

  always @(*) begin
    mul_a = op_y[OP_SCX];
    mul_b = op_y[OP_SCR];
    case (mul_op)
      OP_P16: begin
        mul_a = pwr_job_p;
        mul_b = C_2P16;
      end
      OP_INVP: begin
        mul_a = op_y[OP_RP];
        mul_b = op_y[OP_RP];
      end
      OP_DQ: begin
        mul_a = pwr_dnorm;
        mul_b = op_y[OP_INVP];
      end
      OP_HI1: begin
        mul_a = op_y[OP_DQ];
        mul_b = C_QUARTER;
      end
      OP_RATIO: begin
        mul_a = pwr_p0;
        mul_b = op_y[OP_INVP];
      end
      OP_SQ: begin
        mul_a = op_y[OP_RATIO];
        mul_b = op_y[OP_RR];
      end
      OP_HI2: begin
        mul_a = pwr_trace;
        mul_b = op_y[OP_SUB1];
      end
      OP_RX2: begin
        mul_a = op_y[OP_RX];
        mul_b = op_y[OP_RX];
      end
      OP_TAN: begin
        mul_a = op_y[OP_DIFF];
        mul_b = op_y[OP_RX2];
      end
      OP_LO: begin
        mul_a = op_y[OP_TAN];
        mul_b = C_HALF;
      end
      OP_RAISE: begin
        mul_a = pwr_max_diag;
        mul_b = C_2M13;
      end
      OP_LOF: begin
        mul_a = pwr_pivot0 ? pwr_min_diag : pwr_trace;
        mul_b = pwr_pivot0 ? C_2M14 : C_2M24;
      end
      OP_SCX: begin
        mul_a = pwr_job_p;
        mul_b = op_y[OP_SCRP];
      end
      default: begin
        mul_a = op_y[OP_SCX];
        mul_b = op_y[OP_SCR];
      end
    endcase
  end

  always @(*) begin
    if (add_op == OP_SUB1) begin
      add_a = op_y[OP_SQ];
      add_b = C_NEG_ONE;
    end else begin
      add_a = pwr_p0;
      add_b = {~pwr_job_p[XW-1], pwr_job_p[XW-2:0]};
    end
  end

  always @(*) begin
    case (rsq_op)
      OP_RR:   rsq_a = op_y[OP_RATIO];
      OP_RX:   rsq_a = pwr_x0;
      OP_SCR:  rsq_a = pwr_pv;
      default: rsq_a = pwr_job_p;
    endcase
  end

  // units, each with the operation it carries
  reg [XW-1:0] mul_a_s1;
  reg [XW-1:0] mul_b_s1;
  reg [XW-1:0] add_a_s1;
  reg [XW-1:0] add_b_s1;
  reg [XW-1:0] rsq_a_s1;
  reg [UST_MUL_LAT:0] mul_pipe_valid;
  reg [UST_ADD_LAT:0] add_pipe_valid;
  reg [UST_RSQRT_LAT:0] rsq_pipe_valid;
  reg [OP_W-1:0] mul_pipe_op[0:UST_MUL_LAT];
  reg [OP_W-1:0] add_pipe_op[0:UST_ADD_LAT];
  reg [OP_W-1:0] rsq_pipe_op[0:UST_RSQRT_LAT];
  wire [XW-1:0] mul_y;
  wire [XW-1:0] add_y;
  wire [XW-1:0] rsq_y;
  wire mul_ret = mul_pipe_valid[UST_MUL_LAT];
  wire add_ret = add_pipe_valid[UST_ADD_LAT];
  wire rsq_ret = rsq_pipe_valid[UST_RSQRT_LAT];
  wire [OP_W-1:0] mul_ret_op = mul_pipe_op[UST_MUL_LAT];
  wire [OP_W-1:0] add_ret_op = add_pipe_op[UST_ADD_LAT];
  wire [OP_W-1:0] rsq_ret_op = rsq_pipe_op[UST_RSQRT_LAT];
  wire op_quiet = (op_ready == {OPS{1'b0}}) && !(|mul_pipe_valid) && !(|add_pipe_valid) &&
      !(|rsq_pipe_valid);

  ust_fp_mul #(
      .IN_EXP_W (UST_XEXP_W),
      .OUT_EXP_W(UST_XEXP_W)
  ) u_mul (
      .clk(clk),
      .a  (mul_a_s1),
      .b  (mul_b_s1),
      .y  (mul_y)
  );

  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_add (
      .clk(clk),
      .a  (add_a_s1),
      .b  (add_b_s1),
      .y  (add_y)
  );

  ust_fp_rsqrt #(
      .EXP_W(UST_XEXP_W)
  ) u_rsqrt (
      .clk(clk),
      .a  (rsq_a_s1),
      .y  (rsq_y)
  );

  // probe evaluation, p = ||Y||^2 - mu ||X||^2, on units of its own
  reg [W-1:0] ev_mu_s1;
  reg [XW-1:0] ev_x_s1;
  reg [XW-1:0] ev_y_s4;
  reg [EV_LAT-1:0] ev_valid;
  reg [SLOT_W-1:0] ev_pipe_slot[0:EV_LAT-1];
  wire [XW-1:0] ev_mul_y;
  wire [XW-1:0] ev_add_y;

  // mu is widened at the multiplier, where only the exponent sum sees it. The fraction passes
  // unchanged, because the multiplier reads zero and saturation from the exponent alone.
  wire [XW-1:0] ev_mu_x = {ev_mu_s1[W-1], widen_exp(ev_mu_s1[W-2:FRAC_W]), ev_mu_s1[FRAC_W-1:0]};

  ust_fp_mul #(
      .IN_EXP_W (UST_XEXP_W),
      .OUT_EXP_W(UST_XEXP_W)
  ) u_ev_mul (
      .clk(clk),
      .a  (ev_mu_x),
      .b  (ev_x_s1),
      .y  (ev_mul_y)
  );

  // the product goes into the adder straight from the multiplier's output register
  ust_fp_add #(
      .EXP_W(UST_XEXP_W)
  ) u_ev_add (
      .clk(clk),
      .a  (ev_y_s4),
      .b  ({~ev_mul_y[XW-1], ev_mul_y[XW-2:0]}),
      .y  (ev_add_y)
  );

  wire ev_take_y = ev_valid[UST_MUL_LAT-1];
  wire ev_finish = ev_valid[EV_LAT-1];
  wire [SLOT_W-1:0] ev_slot = ev_pipe_slot[EV_LAT-1];
  wire [XW-1:0] ev_ynorm = slot_ynorm[ev_slot];
  wire [XW-1:0] ev_p = ev_add_y;
  wire ev_feasible = !slot_inf[ev_slot] && !ext_over(
      ev_p[XW-2:FRAC_W]
  ) && !ext_lt(
      pwr_p16, ev_ynorm
  );
  wire ev_ok = ev_feasible && !ext_lt(pwr_job_p, ev_p);
  wire ev_tiny = ext_pos(ev_p) && ext_lt(ev_p, pwr_p_tiny);

  // probe issue
  wire round_issue = (pwr_state == ST_ROUND) && (pwr_issued != 2'd3);
  wire final_issue = (pwr_state == ST_FINAL) && pwr_hi_initial;
  wire probe0_issue = (pwr_state == ST_PROBE0);
  wire [SLOT_W-1:0] pwr_final_slot = probe_slot(2'd0, pwr_inc_valid, pwr_x_slot);
  reg [SLOT_W-1:0] round_slot;
  reg [W-1:0] round_mu;

  // next probe of the round, read with constant indices so that it stays inside [1:3]
  always @(*) begin
    case (pwr_issued)
      2'd0: begin
        round_slot = pwr_probe_slot[1];
        round_mu   = pwr_probe_mu[1];
      end
      2'd1: begin
        round_slot = pwr_probe_slot[2];
        round_mu   = pwr_probe_mu[2];
      end
      default: begin
        round_slot = pwr_probe_slot[3];
        round_mu   = pwr_probe_mu[3];
      end
    endcase
  end

  assign pwr_chol_start = chol_ready && (round_issue || final_issue || probe0_issue);
  assign pwr_chol_slot = round_issue ? round_slot : final_issue ? pwr_final_slot : {SLOT_W{1'b0}};
  assign pwr_chol_mu = round_issue ? round_mu : final_issue ? pwr_hi : {W{1'b0}};

  // round outcome
  wire [SLOT_W-1:0] slot_q1 = pwr_probe_slot[1];
  wire [SLOT_W-1:0] slot_q2 = pwr_probe_slot[2];
  wire [SLOT_W-1:0] slot_q3 = pwr_probe_slot[3];
  wire [SLOTS-1:0] slot_eval_now = slot_eval | ({{(SLOTS - 1) {1'b0}}, ev_finish} << ev_slot);
  wire round_evaluated = slot_eval_now[slot_q1] && slot_eval_now[slot_q2] && slot_eval_now[slot_q3];
  // The upper quarter point lo + floor(3 span / 4) is summed as lo + span / 2 + span / 4, with a
  // carry in where both low bits of the span are set. A carry-save row is registered in PLACE and
  // its one add lands in the first cycle of the round, two cycles before the third probe can
  // issue, while the bracket still holds.
  wire [W-1:0] quarter_half = pwr_span[W:1];
  wire [W-1:0] quarter_fourth = pwr_span[W+1:2];
  reg [W-1:0] quarter_sum;
  // the top carry falls out of the W-bit pattern
  /* verilator lint_off UNUSEDSIGNAL */
  reg [W-1:0] quarter_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg quarter_low;

  always @(posedge clk) begin
    quarter_sum <= pwr_lo ^ quarter_half ^ quarter_fourth;
    quarter_carry <= (pwr_lo & quarter_half) | (pwr_lo & quarter_fourth) |
        (quarter_half & quarter_fourth);
    quarter_low <= pwr_span[1] & pwr_span[0];
  end

  // A factor outside the wide range is applied as 2^e and then f 2^-e, with e half its unbiased
  // exponent rounded toward zero. f lies between about 2^-197 and 2^190, so both are wide.
  wire [XW-1:0] scale_factor = op_y[OP_SCS];
  wire [XE_W-1:0] scale_exp = scale_factor[XW-2:FRAC_W];
  wire scale_split = (scale_exp != {XE_W{1'b0}}) && ((scale_exp < XE_WIDE_MIN) ||
      (scale_exp > XE_WIDE_MAX));
  wire signed [XE_W:0] scale_unbiased = $signed({1'b0, scale_exp}) - UST_XEXP_BIAS;
  wire signed [XE_W:0] scale_toward_zero = {{XE_W{1'b0}}, scale_unbiased[XE_W]};
  wire signed [XE_W:0] scale_half = (scale_unbiased + scale_toward_zero) >>> 1;
  // both exponents lie inside the wide range, so their top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [XE_W:0] scale_first_exp = scale_half + UST_EXP_BIAS;
  wire signed [XE_W:0] scale_second_exp = scale_unbiased - scale_half + UST_EXP_BIAS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W-1:0] scale_first = {1'b0, scale_first_exp[UST_EXP_W-1:0], {FRAC_W{1'b0}}};
  wire [W-1:0] scale_second = {
    scale_factor[XW-1], scale_second_exp[UST_EXP_W-1:0], scale_factor[FRAC_W-1:0]
  };

  // After a search, p <= P 2^2c gives the factor 2^-c with no arithmetic. Only p above it takes
  // the root, which then lies below 2^-c up to its rounding.
  wire scale_by_unscale = pwr_v_scaled && ext_pos(mac_pv);
  wire [XW-1:0] scale_budget = pwr_v_scaled ? pwr_job_p : widen(ctl_job_p);

  // Probe 0 runs again with c_0 = c - floor(e' / 2), e' the unbiased exponent of the held p(0),
  // and the budget and 2^-c_0 of the check that follows move with it. 2^-c_0 can lie far below
  // the wide range, so it is split as a scale factor would be, and a part below 2^-126 is +0.
  wire signed [XE_W:0] p0_unbiased = $signed({1'b0, pwr_p0[XW-2:FRAC_W]}) - UST_XEXP_BIAS;
  wire signed [XE_W:0] p0_half = p0_unbiased >>> 1;
  wire signed [XE_W:0] repeat_shift = {pwr_d_shift[9], pwr_d_shift} - p0_half;
  wire signed [XE_W:0] repeat_unscale = -repeat_shift;
  wire signed [XE_W:0] repeat_toward_zero = {{XE_W{1'b0}}, repeat_unscale[XE_W]};
  wire signed [XE_W:0] repeat_half = (repeat_unscale + repeat_toward_zero) >>> 1;
  wire repeat_split = (repeat_unscale < -UST_EXP_BIAS + 1);
  wire signed [XE_W:0] repeat_first_exp = (repeat_split ? repeat_half : repeat_unscale) +
      UST_EXP_BIAS;
  wire signed [XE_W:0] repeat_second_exp = repeat_unscale - repeat_half + UST_EXP_BIAS;
  wire [XE_W-1:0] repeat_budget_exp = pwr_job_p[XW-2:FRAC_W] - {p0_half[XE_W-2:0], 1'b0};

  wire unscale_one = (pwr_unscale == UST_WIDE_ONE);

  integer stage;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state <= ST_IDLE;
      pwr_round <= 4'd0;
      pwr_scale_go <= 1'b0;
      pwr_mu_zero <= 1'b0;
      pwr_v_scaled <= 1'b0;
      pwr_repeat <= 1'b0;
      pwr_d_shift <= 10'sd0;
      pwr_issued <= 2'd0;
      pwr_hi_initial <= 1'b0;
      pwr_inc_valid <= 1'b0;
      pwr_feas0 <= 1'b0;
      pwr_pivot0 <= 1'b0;
      pwr_done <= 1'b0;
      pwr_mu0_infeasible <= 1'b0;
      pwr_search_fail <= 1'b0;
      pwr_x_slot <= {SLOT_W{1'b0}};
      pwr_scale_done <= 1'b0;
      pwr_scale_run <= 1'b0;
      pwr_scale_split <= 1'b0;
      slot_eval <= {SLOTS{1'b0}};
      slot_ok <= {SLOTS{1'b0}};
      slot_inf <= {SLOTS{1'b0}};
      op_search <= 1'b0;
      op_probe0 <= 1'b0;
      op_scale <= 1'b0;
      op_issued <= {OPS{1'b0}};
      op_done <= {OPS{1'b0}};
      mul_pipe_valid <= {(UST_MUL_LAT + 1) {1'b0}};
      add_pipe_valid <= {(UST_ADD_LAT + 1) {1'b0}};
      rsq_pipe_valid <= {(UST_RSQRT_LAT + 1) {1'b0}};
      for (stage = 0; stage <= UST_MUL_LAT; stage = stage + 1) mul_pipe_op[stage] <= {OP_W{1'b0}};
      for (stage = 0; stage <= UST_ADD_LAT; stage = stage + 1) add_pipe_op[stage] <= {OP_W{1'b0}};
      for (stage = 0; stage <= UST_RSQRT_LAT; stage = stage + 1) rsq_pipe_op[stage] <= {OP_W{1'b0}};
      ev_valid <= {EV_LAT{1'b0}};
      for (stage = 0; stage < EV_LAT; stage = stage + 1) ev_pipe_slot[stage] <= {SLOT_W{1'b0}};
    end else begin
      pwr_done <= 1'b0;
      pwr_scale_done <= 1'b0;

      // operation issue and return
      mul_pipe_valid <= {mul_pipe_valid[UST_MUL_LAT-1:0], mul_issue};
      add_pipe_valid <= {add_pipe_valid[UST_ADD_LAT-1:0], add_issue};
      rsq_pipe_valid <= {rsq_pipe_valid[UST_RSQRT_LAT-1:0], rsq_issue};
      mul_pipe_op[0] <= mul_op;
      add_pipe_op[0] <= add_op;
      rsq_pipe_op[0] <= rsq_op;
      for (stage = 1; stage <= UST_MUL_LAT; stage = stage + 1) begin
        mul_pipe_op[stage] <= mul_pipe_op[stage-1];
      end
      for (stage = 1; stage <= UST_ADD_LAT; stage = stage + 1) begin
        add_pipe_op[stage] <= add_pipe_op[stage-1];
      end
      for (stage = 1; stage <= UST_RSQRT_LAT; stage = stage + 1) begin
        rsq_pipe_op[stage] <= rsq_pipe_op[stage-1];
      end
      if (mul_issue) op_issued[mul_op] <= 1'b1;
      if (add_issue) op_issued[add_op] <= 1'b1;
      if (rsq_issue) op_issued[rsq_op] <= 1'b1;
      if (mul_ret) op_done[mul_ret_op] <= 1'b1;
      if (add_ret) op_done[add_ret_op] <= 1'b1;
      if (rsq_ret) op_done[rsq_ret_op] <= 1'b1;

      // evaluation pipeline
      ev_valid <= {ev_valid[EV_LAT-2:0], chol_done};
      ev_pipe_slot[0] <= chol_done_slot;
      for (stage = 1; stage < EV_LAT; stage = stage + 1) begin
        ev_pipe_slot[stage] <= ev_pipe_slot[stage-1];
      end

      // slot bookkeeping
      if (pwr_chol_start) begin
        slot_eval[pwr_chol_slot] <= 1'b0;
      end
      if (chol_done) begin
        slot_inf[chol_done_slot] <= chol_infeasible | ext_over(chol_ynorm[XW-2:FRAC_W]) |
            ext_over(chol_xnorm[XW-2:FRAC_W]);
      end
      if (ev_finish) begin
        slot_eval[ev_slot] <= 1'b1;
        slot_ok[ev_slot]   <= ev_ok;
      end

      case (pwr_state)
        ST_IDLE: begin
          if (ctl_pwr_start) begin
            pwr_state <= ST_PROBE0;
            pwr_repeat <= 1'b0;
            pwr_d_shift <= -{job_p_half[UST_EXP_W], job_p_half};
            pwr_mu_zero <= 1'b0;
            pwr_round <= 4'd0;
            pwr_mu0_infeasible <= 1'b0;
            pwr_search_fail <= 1'b0;
            pwr_inc_valid <= 1'b0;
            pwr_hi_initial <= 1'b1;
            slot_eval <= {SLOTS{1'b0}};
            op_search <= 1'b1;
            op_probe0 <= 1'b0;
            op_issued <= {OPS{1'b0}};
            op_done <= {OPS{1'b0}};
            // no incumbent yet, so name the one slot that probe 0 and the rounds leave alone
            pwr_x_slot <= SPARE_SLOT;
          end else if (ctl_pwr_scale_start) begin
            // the op flags are cleared with or without a pass, so the compare does not reach them
            op_issued <= {OPS{1'b0}};
            op_done <= {OPS{1'b0}};
            pwr_scale_split <= 1'b0;
            if (ext_pos(mac_pv) && (ctl_pwr_scale_force || ext_lt(scale_budget, mac_pv))) begin
              pwr_scale_go <= 1'b1;
              pwr_state <= ST_SCALE;
              op_scale <= 1'b1;
            end else begin
              pwr_scale_go <= scale_by_unscale && !unscale_one;
              pwr_scale_split <= scale_by_unscale && pwr_unscale_split;
              pwr_state <= ST_SCALE_DONE;
            end
          end
        end
        ST_ARITH: begin
          if (bounds_ready) pwr_state <= ST_CLAMP;
        end
        ST_SCALE: begin
          if (op_done[OP_SCS]) begin
            op_scale <= 1'b0;
            pwr_state <= ST_IDLE;
            pwr_scale_done <= 1'b1;
            // only a check after a search leaves out a factor of one
            pwr_scale_run <= !(pwr_v_scaled && scale_factor == C_ONE);
            pwr_scale_split <= scale_split;
            pwr_v_scaled <= 1'b0;
          end
        end
        ST_PROBE0: begin
          if (pwr_chol_start) pwr_state <= ST_PROBE0_WAIT;
        end
        ST_PROBE0_WAIT: begin
          if (ev_finish) begin
            pwr_feas0 <= ev_feasible;
            // the repeated run ends the search whatever its p, failed when infeasible
            if (ev_ok || pwr_repeat) begin
              pwr_mu_zero <= 1'b1;
              pwr_search_fail <= pwr_repeat && !ev_feasible;
              pwr_state <= (ev_tiny && !pwr_repeat) ? ST_REPEAT : ST_DONE;
              pwr_x_slot <= {SLOT_W{1'b0}};
            end else begin
              pwr_mu0_infeasible <= !ev_feasible;
              pwr_state <= ST_ARITH;
            end
          end
          if (chol_done) begin
            pwr_pivot0 <= chol_pivot_fail;
            op_probe0  <= 1'b1;
          end
        end
        ST_REPEAT: begin
          pwr_state   <= ST_PROBE0;
          pwr_repeat  <= 1'b1;
          pwr_d_shift <= repeat_shift[9:0];
          pwr_x_slot  <= SPARE_SLOT;
        end
        ST_CLAMP: begin
          pwr_state <= ST_SPLIT;
        end
        ST_SPLIT: begin
          pwr_state <= ST_PLACE;
        end
        ST_PLACE: begin
          pwr_state  <= ST_ROUND;
          pwr_issued <= 2'd0;
        end
        ST_ROUND: begin
          if (pwr_chol_start) pwr_issued <= pwr_issued + 2'd1;
          if (pwr_issued == 2'd3 && round_evaluated) pwr_state <= ST_DECIDE;
        end
        ST_DECIDE: begin
          pwr_round <= pwr_round + 4'd1;
          if (slot_ok[slot_q1]) begin
            pwr_x_slot <= slot_q1;
          end else if (slot_ok[slot_q2]) begin
            pwr_x_slot <= slot_q2;
          end else if (slot_ok[slot_q3]) begin
            pwr_x_slot <= slot_q3;
          end
          if (slot_ok[slot_q1] || slot_ok[slot_q2] || slot_ok[slot_q3]) begin
            pwr_inc_valid  <= 1'b1;
            pwr_hi_initial <= 1'b0;
          end
          if (pwr_round + 4'd1 == ctl_job_rounds) begin
            pwr_state <= ST_FINAL;
          end else begin
            pwr_state <= ST_PLACE;
          end
        end
        ST_FINAL: begin
          // the bracket's upper end already has its probe unless it is still the initial bound
          if (!pwr_hi_initial) begin
            pwr_state <= ST_DONE;
          end else if (pwr_chol_start) begin
            pwr_state <= ST_FINAL_WAIT;
          end
        end
        ST_FINAL_WAIT: begin
          if (ev_finish) begin
            pwr_state <= ST_DONE;
            pwr_x_slot <= pwr_final_slot;
            pwr_search_fail <= !ev_feasible;
          end
        end
        ST_DONE: begin
          // bound operations still in flight after an early mu = 0 finish retire first
          if (op_quiet) begin
            op_search <= 1'b0;
            op_probe0 <= 1'b0;
            pwr_state <= ST_IDLE;
            pwr_done <= 1'b1;
            pwr_v_scaled <= !pwr_search_fail;
          end
        end
        ST_SCALE_DONE: begin
          pwr_state <= ST_IDLE;
          pwr_scale_done <= 1'b1;
          pwr_scale_run <= pwr_scale_go;
          pwr_v_scaled <= 1'b0;
        end
        default: pwr_state <= ST_IDLE;
      endcase
    end
  end

  // operands, scalars and bracket
  always @(posedge clk) begin
    if (mul_issue) begin
      mul_a_s1 <= mul_a;
      mul_b_s1 <= mul_b;
    end
    if (add_issue) begin
      add_a_s1 <= add_a;
      add_b_s1 <= add_b;
    end
    if (rsq_issue) rsq_a_s1 <= rsq_a;
    if (mul_ret) op_y[mul_ret_op] <= mul_y;
    if (add_ret) op_y[add_ret_op] <= add_y;
    if (rsq_ret) op_y[rsq_ret_op] <= rsq_y;

    if (chol_done) begin
      ev_mu_s1 <= slot_mu[chol_done_slot];
      ev_x_s1  <= chol_xnorm;
    end
    if (ev_take_y) ev_y_s4 <= slot_ynorm[ev_pipe_slot[UST_MUL_LAT-1]];

    if (pwr_chol_start) begin
      slot_mu[pwr_chol_slot] <= pwr_chol_mu;
    end
    if (chol_done) begin
      slot_ynorm[chol_done_slot] <= chol_ynorm;
    end
    if (chol_done && pwr_state == ST_PROBE0_WAIT) begin
      pwr_trace <= chol_trace;
      pwr_max_diag <= widen(chol_max_diag);
      pwr_min_diag <= widen(chol_min_diag);
      pwr_dnorm <= chol_dnorm;
      pwr_x0 <= chol_xnorm;
    end
    if (ev_finish && pwr_state == ST_PROBE0_WAIT) begin
      pwr_p0 <= ev_p;
    end
    // the search sees the budget at its own scale, the scale check the true P
    if (pwr_state == ST_IDLE && (ctl_pwr_start || ctl_pwr_scale_start)) begin
      pwr_job_p <= ctl_pwr_start ? job_p_search : widen(ctl_job_p);
    end
    if (pwr_state == ST_IDLE && ctl_pwr_start) begin
      pwr_p_tiny <= {1'b0, job_p_search[XW-2:FRAC_W] - 10'd64, job_p_search[FRAC_W-1:0]};
      pwr_unscale <= {1'b0, job_unscale_exp[UST_EXP_W-1:0], {FRAC_W{1'b0}}};
      pwr_unscale_second <= UST_WIDE_ONE;
      pwr_unscale_split <= 1'b0;
    end
    if (pwr_state == ST_REPEAT) begin
      pwr_job_p <= {1'b0, repeat_budget_exp, pwr_job_p[FRAC_W-1:0]};
      pwr_unscale <= pow2_wide(repeat_first_exp);
      pwr_unscale_second <= repeat_split ? pow2_wide(repeat_second_exp) : UST_WIDE_ONE;
      pwr_unscale_split <= repeat_split;
    end
    if (pwr_state == ST_IDLE && ctl_pwr_scale_start) begin
      pwr_pv <= mac_pv;
      pwr_scale <= scale_by_unscale ? pwr_unscale : UST_WIDE_ONE;
      pwr_scale_second <= scale_by_unscale ? pwr_unscale_second : UST_WIDE_ONE;
    end
    if (pwr_state == ST_SCALE && op_done[OP_SCS]) begin
      pwr_scale <= scale_split ? scale_first : narrow(op_y[OP_SCS]);
      pwr_scale_second <= scale_split ? scale_second : UST_WIDE_ONE;
    end

    // initial bracket, chosen at the extended range and then rounded to wide
    if (pwr_state == ST_ARITH && bounds_ready) begin
      pwr_hi <= narrow(op_y[OP_HI1]);
      if (pwr_feas0) begin
        pwr_lo <= narrow(op_y[OP_LO]);
        if (ext_pos(op_y[OP_HI2]) && ext_lt(op_y[OP_HI2], op_y[OP_HI1])) begin
          pwr_hi <= narrow(op_y[OP_HI2]);
        end
      end else begin
        pwr_lo <= narrow(op_y[OP_LOF]);
        if (ext_lt(op_y[OP_HI1], op_y[OP_RAISE])) pwr_hi <= narrow(op_y[OP_RAISE]);
      end
    end

    if (pwr_state == ST_CLAMP && wide_lt(pwr_hi, pwr_lo)) begin
      pwr_lo <= pwr_hi;
    end
    // the split follows the bracket, which holds still from PLACE through the round
    pwr_span <= {2'b00, pwr_hi - pwr_lo};

    // spans of the four brackets a round can keep, so that DECIDE can hand PLACE the next split
    pwr_span_next[0] <= pwr_probe_mu[1] - pwr_lo;
    pwr_span_next[1] <= pwr_probe_mu[2] - pwr_probe_mu[1];
    pwr_span_next[2] <= pwr_probe_mu[3] - pwr_probe_mu[2];
    pwr_span_next[3] <= pwr_hi - pwr_probe_mu[3];

    if (pwr_state == ST_DECIDE) begin
      if (slot_ok[slot_q1]) begin
        pwr_hi   <= pwr_probe_mu[1];
        pwr_span <= {2'b00, pwr_span_next[0]};
      end else if (slot_ok[slot_q2]) begin
        pwr_lo   <= pwr_probe_mu[1];
        pwr_hi   <= pwr_probe_mu[2];
        pwr_span <= {2'b00, pwr_span_next[1]};
      end else if (slot_ok[slot_q3]) begin
        pwr_lo   <= pwr_probe_mu[2];
        pwr_hi   <= pwr_probe_mu[3];
        pwr_span <= {2'b00, pwr_span_next[2]};
      end else begin
        pwr_lo   <= pwr_probe_mu[3];
        pwr_span <= {2'b00, pwr_span_next[3]};
      end
    end
    if (pwr_state == ST_PLACE) begin
      pwr_probe_mu[1] <= pwr_lo + pwr_span[W+1:2];
      pwr_probe_mu[2] <= pwr_lo + pwr_span[W:1];
      for (q = 1; q <= 3; q = q + 1) begin
        pwr_probe_slot[q] <= probe_slot(q[1:0] - 2'd1, pwr_inc_valid, pwr_x_slot);
      end
    end

    if (pwr_state == ST_ROUND && pwr_issued == 2'd0) begin
      pwr_probe_mu[3] <= quarter_sum + {quarter_carry[W-2:0], quarter_low};
    end

    if (pwr_state == ST_DONE) begin
      pwr_mu <= pwr_mu_zero ? {W{1'b0}} : pwr_hi;
    end
  end

endmodule
