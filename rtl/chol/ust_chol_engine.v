module ust_chol_engine (
    clk,
    rst_n,
    eng_start,
    eng_rows,
    eng_busy,
    eng_ld_issue,
    eng_ld_next,
    eng_ld_arrive,
    eng_ld_arrive_row,
    eng_ld_bdiag,
    eng_ld_valid,
    eng_ld_row,
    eng_ld_diag,
    eng_d_data,
    eng_a_busy,
    eng_op_req,
    eng_op_urgent,
    eng_op_first,
    eng_op_conj,
    eng_op_vec,
    eng_op_mult,
    eng_op_cross,
    eng_op_keep,
    eng_op_par,
    eng_scale_next,
    eng_op_grant,
    eng_op_unit,
    eng_unit_sum,
    eng_unit_raw,
    eng_sum_old,
    eng_a_rd_en,
    eng_a_rd_addr,
    eng_a_rd_data,
    eng_a_wr_en,
    eng_a_wr_addr,
    eng_a_wr_data,
    eng_x_rd_en,
    eng_x_rd_addr,
    eng_x_rd_data,
    eng_x_wr_en,
    eng_x_wr_addr,
    eng_x_wr_data,
    eng_finish,
    eng_retire,
    eng_ynorm,
    eng_xnorm,
    eng_infeasible,
    eng_pivot_fail,
    eng_min_diag,
    eng_trace,
    eng_max_diag,
    eng_dnorm
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam ROW_ADDR_W = $clog2(UST_L_MAX);
  localparam LANES = UST_L_MAX + 1;
  localparam A_W = LANES * UST_CWIDE_W;
  localparam X_W = UST_L_MAX * UST_CWIDE_W;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_XEXP_W-1:0] XEXP_ABOVE_WIDE = UST_EXP_SAT - UST_EXP_BIAS + UST_XEXP_BIAS;
  localparam D_W = 2 * UST_CWIDE_W;

  // op kinds and pipeline depths
  localparam KIND_W = 2;
  localparam UNITS = (UST_L_MAX > 8) ? 2 : 1;
  localparam UNIT_W = 1;

  input clk;
  input rst_n;
  input eng_start;
  input [IDX_W-1:0] eng_rows;
  output eng_busy;
  input eng_ld_issue;
  input [IDX_W-1:0] eng_ld_next;
  input eng_ld_arrive;
  input [IDX_W-1:0] eng_ld_arrive_row;
  input [UST_WIDE_W-1:0] eng_ld_bdiag;
  input eng_ld_valid;
  input [IDX_W-1:0] eng_ld_row;
  input [UST_WIDE_W-1:0] eng_ld_diag;
  input [D_W-1:0] eng_d_data;
  output [UST_L_MAX-1:0] eng_a_busy;
  output eng_op_req;
  output eng_op_urgent;
  output eng_op_first;
  output eng_op_conj;
  output [A_W-1:0] eng_op_vec;
  output [UST_CWIDE_W-1:0] eng_op_mult;
  output [UST_CWIDE_W-1:0] eng_op_cross;
  output [LANES-1:0] eng_op_keep;
  output eng_op_par;
  output [2*UST_XWIDE_W-1:0] eng_scale_next;
  input eng_op_grant;
  input [UNIT_W-1:0] eng_op_unit;
  input [UNITS*A_W-1:0] eng_unit_sum;
  input [A_W-1:0] eng_unit_raw;
  output [A_W-1:0] eng_sum_old;
  output eng_a_rd_en;
  output [ROW_ADDR_W-1:0] eng_a_rd_addr;
  input [A_W-1:0] eng_a_rd_data;
  output eng_a_wr_en;
  output [ROW_ADDR_W-1:0] eng_a_wr_addr;
  output [A_W-1:0] eng_a_wr_data;
  output eng_x_rd_en;
  output [ROW_ADDR_W-1:0] eng_x_rd_addr;
  input [X_W-1:0] eng_x_rd_data;
  output eng_x_wr_en;
  output [ROW_ADDR_W-1:0] eng_x_wr_addr;
  output [X_W-1:0] eng_x_wr_data;
  output eng_finish;
  input eng_retire;
  output [UST_XWIDE_W-1:0] eng_ynorm;
  output [UST_XWIDE_W-1:0] eng_xnorm;
  output eng_infeasible;
  output eng_pivot_fail;
  output [UST_WIDE_W-1:0] eng_min_diag;
  output [UST_XWIDE_W-1:0] eng_trace;
  output [UST_WIDE_W-1:0] eng_max_diag;
  output [UST_XWIDE_W-1:0] eng_dnorm;


  function is_sat;
    input [UST_EXP_W-1:0] exponent;
    begin
      is_sat = (exponent == EXP_SAT);
    end
  endfunction

  // only the exponent field is looked at
  /* verilator lint_off UNUSEDSIGNAL */
  function [UST_EXP_W-1:0] exp_of;
    input [UST_WIDE_W-1:0] value;
    begin
      exp_of = value[SIGN_BIT-1:EXP_LSB];
    end
  endfunction

  // an extended norm of 2^128 or more, beyond the largest finite wide value
  function above_wide;
    input [UST_XWIDE_W-1:0] value;
    begin
      above_wide = (value[UST_XWIDE_W-2:EXP_LSB] >= XEXP_ABOVE_WIDE);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // probe state
  reg chol_busy;
  reg [IDX_W-1:0] chol_l;
  wire chol_start = eng_start;

  assign eng_busy = chol_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_busy <= 1'b0;
      chol_l <= {IDX_W{1'b0}};
    end else if (chol_start) begin
      chol_busy <= 1'b1;
      chol_l <= eng_rows;
    end else if (eng_retire) begin
      chol_busy <= 1'b0;
    end
  end

  // rows with a write on its way, and the holds on X rows
  wire [UST_L_MAX-1:0] chol_a_busy;
  wire [UST_L_MAX-1:0] chol_x_busy;
  wire [UST_L_MAX-1:0] chol_x_hard;
  wire [UST_L_MAX-1:0] chol_x_wait;

  // loads of B and D, from the shared load unit
  wire chol_ld_issue = eng_ld_issue;
  wire [IDX_W-1:0] chol_ld_next = eng_ld_next;
  wire chol_ld_arrive = eng_ld_arrive;
  wire [UST_WIDE_W-1:0] chol_ld_bdiag = eng_ld_bdiag;
  wire chol_ld_v_s3 = eng_ld_valid;
  wire [IDX_W-1:0] chol_ld_row_s3 = eng_ld_row;

  assign eng_a_busy = chol_a_busy;

  // The diagonal of B goes on a cycle after its row arrives, so that the load's
  // lane select stays apart from the trace adder and the running maximum.
  reg chol_bd_valid;
  reg [IDX_W-1:0] chol_bd_row;
  reg [UST_WIDE_W-1:0] chol_bd_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_bd_valid <= 1'b0;
    end else begin
      chol_bd_valid <= chol_ld_arrive;
    end
  end

  always @(posedge clk) begin
    chol_bd_row   <= eng_ld_arrive_row;
    chol_bd_value <= chol_ld_bdiag;
  end

  // absent layers, B_ii = 0, written by the load before any op is granted
  wire chol_ld_absent = (exp_of(chol_ld_bdiag) == {UST_EXP_W{1'b0}});
  reg [UST_L_MAX-1:0] chol_absent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_absent <= {UST_L_MAX{1'b0}};
    end else if (chol_ld_arrive) begin
      chol_absent[eng_ld_arrive_row[ROW_ADDR_W-1:0]] <= chol_ld_absent;
    end
  end

  // between the issue, pivot and back substitution pipelines, some read only by the checker
  wire [A_W-1:0] chol_a_rd_data = eng_a_rd_data;
  wire [X_W-1:0] chol_x_rd_data = eng_x_rd_data;
  wire chol_a_rd_op;
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_x_rd_op;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_sum_in_op;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [A_W-1:0] chol_sum;
  wire chol_out_v;
  wire [KIND_W-1:0] chol_out_kind;
  wire [IDX_W-1:0] chol_out_row;
  wire chol_out_land;
  wire chol_out_next;
  wire chol_next_soon;
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_land_soon;
  wire chol_enter_fwd;
  wire [IDX_W-1:0] chol_enter_k;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_WIDE_W-1:0] chol_out_diag;
  wire [UST_WIDE_W-1:0] chol_land_diag;
  wire chol_pa_wr;
  wire chol_px_wr;
  wire chol_xh_wr;
  wire chol_fwd_eff_on;
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_fwd_pend;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_fwd_issue;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] chol_fwd_eff_k;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] chol_fwd_eff_i;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_piv_r_valid;
  wire [IDX_W-1:0] chol_piv_r_row;
  wire [A_W-1:0] chol_vec0;
  wire [A_W-1:0] chol_vec1;
  // the back unit takes only the X lanes of the scaled row
  /* verilator lint_off UNUSEDSIGNAL */
  wire [A_W-1:0] chol_sc_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IDX_W-1:0] chol_sc_out_row;
  wire chol_sc_out_piv;
  wire chol_sc_out_x;
  wire chol_fwd_last;
  wire [A_W-1:0] chol_pivot_row;
  wire [IDX_W-1:0] chol_pivot_idx;
  wire [X_W-1:0] chol_pivot_y;
  wire chol_pa_pend;
  wire chol_px_pend;
  wire chol_ps_pend;
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_ps_want;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_ps_go;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] chol_ps_row;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_bs_v;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_fail_seen;
  wire [UST_WIDE_W-1:0] chol_min_run;
  wire [UST_WIDE_W-1:0] chol_max_run;
  wire chol_pf_issue;
  wire [ROW_ADDR_W-1:0] chol_pf_row;
  wire [UST_CWIDE_W-1:0] chol_pf_mult;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] chol_pf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire chol_pf_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_bk_want;
  wire chol_bk_issue;
  wire [IDX_W-1:0] chol_bk_eff_i;
  wire [IDX_W-1:0] chol_bk_eff_s;
  wire chol_bk_eff_sel;
  wire chol_bk_fresh;
  wire chol_bk_next;
  wire chol_bk_load_scale;
  wire chol_bk_load_sel;
  wire [IDX_W-1:0] chol_bk_load_s;
  wire [X_W-1:0] chol_x_hold;
  wire [ROW_ADDR_W-1:0] chol_xh_row;
  wire chol_xh_pend;
  wire [IDX_W-1:0] chol_x_made;
  wire chol_norm_y_busy;

  wire chol_a_rd_en;
  wire [ROW_ADDR_W-1:0] chol_a_rd_addr;
  wire chol_x_rd_en;
  wire [ROW_ADDR_W-1:0] chol_x_rd_addr;
  wire chol_a_wr_en;
  wire [ROW_ADDR_W-1:0] chol_a_wr_addr;
  wire [A_W-1:0] chol_a_wr_data;
  wire chol_x_wr_en;
  wire [ROW_ADDR_W-1:0] chol_x_wr_addr;
  wire [X_W-1:0] chol_x_wr_data;

  // issue, scoreboards and write ports
  ust_chol_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .chol_start(chol_start),
      .chol_l(chol_l),
      .chol_ld_issue(chol_ld_issue),
      .chol_ld_next(chol_ld_next),
      .chol_ld_v_s3(chol_ld_v_s3),
      .chol_ld_row_s3(chol_ld_row_s3),
      .chol_absent(chol_absent),
      .eng_op_grant(eng_op_grant),
      .eng_op_unit(eng_op_unit),
      .eng_unit_sum(eng_unit_sum),
      .eng_unit_raw(eng_unit_raw),
      .chol_a_rd_data(chol_a_rd_data),
      .chol_x_rd_data(chol_x_rd_data),
      .chol_pf_issue(chol_pf_issue),
      .chol_pf_row(chol_pf_row),
      .chol_pf_mult(chol_pf_mult),
      .chol_vec0(chol_vec0),
      .chol_vec1(chol_vec1),
      .chol_bk_want(chol_bk_want),
      .chol_bk_issue(chol_bk_issue),
      .chol_bk_eff_i(chol_bk_eff_i),
      .chol_bk_eff_s(chol_bk_eff_s),
      .chol_bk_eff_sel(chol_bk_eff_sel),
      .chol_bk_fresh(chol_bk_fresh),
      .chol_bk_next(chol_bk_next),
      .chol_x_hold(chol_x_hold),
      .chol_xh_row(chol_xh_row),
      .chol_xh_pend(chol_xh_pend),
      .chol_sc_out_piv(chol_sc_out_piv),
      .chol_sc_out_x(chol_sc_out_x),
      .chol_sc_out_row(chol_sc_out_row),
      .chol_pa_pend(chol_pa_pend),
      .chol_px_pend(chol_px_pend),
      .chol_pivot_idx(chol_pivot_idx),
      .chol_pivot_row(chol_pivot_row),
      .chol_pivot_y(chol_pivot_y),
      .eng_op_req(eng_op_req),
      .eng_op_urgent(eng_op_urgent),
      .eng_op_first(eng_op_first),
      .eng_op_conj(eng_op_conj),
      .eng_op_vec(eng_op_vec),
      .eng_op_mult(eng_op_mult),
      .eng_op_cross(eng_op_cross),
      .eng_op_keep(eng_op_keep),
      .eng_op_par(eng_op_par),
      .eng_sum_old(eng_sum_old),
      .chol_a_rd_en(chol_a_rd_en),
      .chol_a_rd_addr(chol_a_rd_addr),
      .chol_a_rd_op(chol_a_rd_op),
      .chol_x_rd_en(chol_x_rd_en),
      .chol_x_rd_addr(chol_x_rd_addr),
      .chol_x_rd_op(chol_x_rd_op),
      .chol_a_wr_en(chol_a_wr_en),
      .chol_a_wr_addr(chol_a_wr_addr),
      .chol_a_wr_data(chol_a_wr_data),
      .chol_x_wr_en(chol_x_wr_en),
      .chol_x_wr_addr(chol_x_wr_addr),
      .chol_x_wr_data(chol_x_wr_data),
      .chol_sum(chol_sum),
      .chol_sum_in_op(chol_sum_in_op),
      .chol_out_v(chol_out_v),
      .chol_out_kind(chol_out_kind),
      .chol_out_row(chol_out_row),
      .chol_out_land(chol_out_land),
      .chol_out_next(chol_out_next),
      .chol_out_diag(chol_out_diag),
      .chol_land_diag(chol_land_diag),
      .eng_ld_diag(eng_ld_diag),
      .chol_pa_wr(chol_pa_wr),
      .chol_px_wr(chol_px_wr),
      .chol_xh_wr(chol_xh_wr),
      .chol_a_busy(chol_a_busy),
      .chol_x_busy(chol_x_busy),
      .chol_x_hard(chol_x_hard),
      .chol_x_wait(chol_x_wait),
      .chol_fwd_eff_on(chol_fwd_eff_on),
      .chol_fwd_pend(chol_fwd_pend),
      .chol_fwd_issue(chol_fwd_issue),
      .chol_fwd_eff_k(chol_fwd_eff_k),
      .chol_fwd_eff_i(chol_fwd_eff_i),
      .chol_land_soon(chol_land_soon),
      .chol_next_soon(chol_next_soon),
      .chol_enter_fwd(chol_enter_fwd),
      .chol_enter_k(chol_enter_k)
  );

  // pivot unit, scaler and vector registers
  ust_chol_pivots u_pivots (
      .clk(clk),
      .rst_n(rst_n),
      .chol_start(chol_start),
      .chol_l(chol_l),
      .chol_ld_arrive(chol_bd_valid),
      .chol_ld_arrive_row(chol_bd_row),
      .chol_ld_bdiag(chol_bd_value),
      .chol_out_v(chol_out_v),
      .chol_out_kind(chol_out_kind),
      .chol_out_row(chol_out_row),
      .chol_out_land(chol_out_land),
      .chol_out_next(chol_out_next),
      .chol_out_diag(chol_out_diag),
      .chol_land_diag(chol_land_diag),
      .chol_sum(chol_sum),
      .chol_bk_load_scale(chol_bk_load_scale),
      .chol_bk_load_sel(chol_bk_load_sel),
      .chol_bk_load_s(chol_bk_load_s),
      .chol_norm_y_busy(chol_norm_y_busy),
      .chol_pa_wr(chol_pa_wr),
      .chol_px_wr(chol_px_wr),
      .chol_piv_r_valid(chol_piv_r_valid),
      .chol_piv_r_row(chol_piv_r_row),
      .chol_vec0(chol_vec0),
      .chol_vec1(chol_vec1),
      .chol_scale_next(eng_scale_next),
      .chol_sc_out(chol_sc_out),
      .chol_sc_out_row(chol_sc_out_row),
      .chol_sc_out_piv(chol_sc_out_piv),
      .chol_sc_out_x(chol_sc_out_x),
      .chol_fwd_last(chol_fwd_last),
      .chol_pivot_row(chol_pivot_row),
      .chol_pivot_idx(chol_pivot_idx),
      .chol_pivot_y(chol_pivot_y),
      .chol_pa_pend(chol_pa_pend),
      .chol_px_pend(chol_px_pend),
      .chol_ps_pend(chol_ps_pend),
      .chol_ps_want(chol_ps_want),
      .chol_ps_go(chol_ps_go),
      .chol_ps_row(chol_ps_row),
      .chol_bs_v(chol_bs_v),
      .chol_fail_seen(chol_fail_seen),
      .chol_min_run(chol_min_run),
      .chol_max_run(chol_max_run)
  );

  // back substitution
  ust_chol_back u_back (
      .clk(clk),
      .rst_n(rst_n),
      .chol_start(chol_start),
      .chol_l(chol_l),
      .chol_piv_r_valid(chol_piv_r_valid),
      .chol_piv_r_row(chol_piv_r_row),
      .chol_a_rd_op(chol_a_rd_op),
      .chol_a_busy(chol_a_busy),
      .chol_a_rd_data(chol_a_rd_data),
      .chol_fwd_eff_on(chol_fwd_eff_on),
      .chol_x_hard(chol_x_hard),
      .chol_x_wait(chol_x_wait),
      .eng_op_grant(eng_op_grant),
      .chol_next_soon(chol_next_soon),
      .chol_fwd_last(chol_fwd_last),
      .chol_sc_out_row(chol_sc_out_row),
      .chol_sc_out_x(chol_sc_out_x),
      .chol_sc_out(chol_sc_out[X_W-1:0]),
      .chol_xh_wr(chol_xh_wr),
      .chol_pf_issue(chol_pf_issue),
      .chol_pf_row(chol_pf_row),
      .chol_pf_mult(chol_pf_mult),
      .chol_pf_count(chol_pf_count),
      .chol_pf_pop(chol_pf_pop),
      .chol_bk_want(chol_bk_want),
      .chol_bk_issue(chol_bk_issue),
      .chol_bk_eff_i(chol_bk_eff_i),
      .chol_bk_eff_s(chol_bk_eff_s),
      .chol_bk_eff_sel(chol_bk_eff_sel),
      .chol_bk_fresh(chol_bk_fresh),
      .chol_bk_next(chol_bk_next),
      .chol_bk_load_scale(chol_bk_load_scale),
      .chol_bk_load_sel(chol_bk_load_sel),
      .chol_bk_load_s(chol_bk_load_s),
      .chol_x_hold(chol_x_hold),
      .chol_xh_row(chol_xh_row),
      .chol_xh_pend(chol_xh_pend),
      .chol_x_made(chol_x_made)
  );

  assign eng_a_rd_en   = chol_a_rd_en;
  assign eng_a_rd_addr = chol_a_rd_addr;
  assign eng_a_wr_en   = chol_a_wr_en;
  assign eng_a_wr_addr = chol_a_wr_addr;
  assign eng_a_wr_data = chol_a_wr_data;
  assign eng_x_rd_en   = chol_x_rd_en;
  assign eng_x_rd_addr = chol_x_rd_addr;
  assign eng_x_wr_en   = chol_x_wr_en;
  assign eng_x_wr_addr = chol_x_wr_addr;
  assign eng_x_wr_data = chol_x_wr_data;

  // norms and diagonal sums
  wire chol_norm_x_busy;
  wire chol_norm_done;
  wire [UST_XWIDE_W-1:0] chol_norm_dnorm;
  wire [UST_XWIDE_W-1:0] chol_norm_ynorm;
  wire [UST_XWIDE_W-1:0] chol_norm_xnorm;
  wire [UST_XWIDE_W-1:0] chol_norm_trace;

  ust_chol_norm u_norm (
      .clk             (clk),
      .rst_n           (rst_n),
      .norm_clear      (chol_start),
      .norm_rows       (chol_l),
      .norm_d_valid    (chol_ld_arrive),
      .norm_d_data     (chol_ld_absent ? {D_W{1'b0}} : eng_d_data),
      .norm_trace_valid(chol_bd_valid),
      .norm_trace_in   (chol_bd_value),
      .norm_y_start    (chol_sc_out_piv),
      .norm_y_count    (chol_sc_out_row + 1'b1),
      .norm_y_row      (chol_pivot_row[X_W-1:0]),
      .norm_y_busy     (chol_norm_y_busy),
      .norm_x_start    (chol_sc_out_x),
      .norm_x_count    (chol_l),
      .norm_x_row      (chol_x_hold),
      .norm_x_busy     (chol_norm_x_busy),
      .norm_done       (chol_norm_done),
      .norm_dnorm      (chol_norm_dnorm),
      .norm_ynorm      (chol_norm_ynorm),
      .norm_xnorm      (chol_norm_xnorm),
      .norm_trace      (chol_norm_trace)
  );

  // Saturation of any row the probe writes or lands. The detects are
  // registered lane by lane and ORed into the sticky flag a cycle later, so
  // they add nothing to the write ports or the landing path.
  wire chol_land_any = chol_out_land || chol_out_next;
  reg [2*LANES-1:0] chol_sat_a;
  reg [2*UST_L_MAX-1:0] chol_sat_x;
  reg [2*LANES-1:0] chol_sat_land;
  reg chol_sat_pend;
  reg chol_sat_seen;
  integer part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_sat_a <= {(2 * LANES) {1'b0}};
      chol_sat_x <= {(2 * UST_L_MAX) {1'b0}};
      chol_sat_land <= {(2 * LANES) {1'b0}};
      chol_sat_pend <= 1'b0;
    end else begin
      for (part = 0; part < 2 * LANES; part = part + 1) begin
        chol_sat_a[part] <= chol_a_wr_en && is_sat(
            exp_of(chol_a_wr_data[part*UST_WIDE_W+:UST_WIDE_W])
        );
        chol_sat_land[part] <= chol_land_any && is_sat(
            exp_of(chol_sum[part*UST_WIDE_W+:UST_WIDE_W])
        );
      end
      for (part = 0; part < 2 * UST_L_MAX; part = part + 1) begin
        chol_sat_x[part] <= chol_x_wr_en &&
            is_sat(exp_of(chol_x_wr_data[part*UST_WIDE_W+:UST_WIDE_W]));
      end
      chol_sat_pend <= chol_a_wr_en || chol_x_wr_en || chol_land_any;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_sat_seen <= 1'b0;
    end else if (chol_start) begin
      chol_sat_seen <= 1'b0;
    end else if ((chol_sat_a != {(2 * LANES) {1'b0}}) || (chol_sat_x != {(2 * UST_L_MAX) {1'b0}}) ||
                 (chol_sat_land != {(2 * LANES) {1'b0}})) begin
      chol_sat_seen <= 1'b1;
    end
  end

  // completion, held until the probe is retired and its last detect is in the flag
  assign eng_finish = chol_busy && (chol_x_made == chol_l) && !chol_xh_pend && !chol_pa_pend &&
      !chol_px_pend && !chol_norm_x_busy && chol_norm_done && !chol_norm_y_busy &&
      !chol_ps_pend && (chol_a_busy == {UST_L_MAX{1'b0}}) && (chol_x_busy == {UST_L_MAX{1'b0}}) &&
      !chol_sat_pend;

  assign eng_ynorm = chol_norm_ynorm;
  assign eng_xnorm = chol_norm_xnorm;
  assign eng_infeasible = chol_fail_seen || chol_sat_seen || above_wide(
      chol_norm_ynorm
  ) || above_wide(
      chol_norm_xnorm
  );
  assign eng_pivot_fail = chol_fail_seen;
  assign eng_min_diag = chol_min_run;
  assign eng_trace = chol_norm_trace;
  assign eng_max_diag = chol_max_run;
  assign eng_dnorm = chol_norm_dnorm;

endmodule

