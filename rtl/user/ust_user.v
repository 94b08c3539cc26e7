module ust_user (
    clk,
    rst_n,
    ctl_user_start,
    ctl_user_iter,
    ctl_job_k,
    ctl_job_l,
    ctl_job_n,
    ctl_job_thr,
    ctl_user_nrx,
    ctl_user_nstr,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_user_alpha,
    ctl_user_sigma2,
    ctl_layer_user,
    mac_hv_rows,
    user_mem_req,
    user_mem_region,
    user_mem_buf,
    user_mem_col,
    user_mem_major,
    user_mem_minor,
    mem_user_mem_rdata,
    mac_t_req,
    mac_t_layer,
    mac_t_col,
    user_t_data,
    chol_d_req,
    chol_d_row,
    pwr_d_shift,
    user_d_data,
    user_done,
    user_wsr,
    user_guard_fail,
    user_converged,
    user_numeric
);

  /* verilator lint_off UNUSEDPARAM */
  // only a few of the shared constants are used here
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = UST_WIDE_W;
  localparam CW = UST_CWIDE_W;
  localparam DIM_W = UST_DIM_W;
  localparam USER_W = UST_USER_W;
  localparam LAYER_W = $clog2(UST_L_MAX);
  localparam USER_SEL_W = $clog2(UST_K_MAX);
  localparam ROWBUF_DEPTH = 4 * UST_L_MAX;
  localparam T_DEPTH = 4 * UST_L_MAX;
  localparam T_ADDR_W = LAYER_W + 2;
  localparam D_W = 2 * CW;
  localparam D_SHIFT_W = 10;
  localparam WEIGHT_SHIFT_W = 8;
  localparam FW = UST_WIDE_FRAC_W;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;

  // groups of four users, filled two at a time, run on either core
  localparam CTX = 4;
  localparam CTX_W = 2;
  localparam R_REGS = 10;
  localparam X_REGS = 8;

  // the row's parts go four at a time through two levels to the fold with the user's peak
  localparam PEAK_MID = UST_L_MAX / 2;
  localparam PEAK_TOP = (PEAK_MID + 3) / 4;

  // cycles per layer, enough for a sum to leave the adder as its next term reads it, and for
  // the ten pairs of four rows on two lanes
  localparam integer ACC_SPAN = UST_ADD_LAT + 1;
  localparam integer ACC_CYCLES = (ACC_SPAN > 5) ? ACC_SPAN : 5;
  localparam [2:0] ACC_PERIOD = ACC_CYCLES[2:0];
  localparam [4:0] DRAIN_CYCLES = UST_CMUL_LAT + UST_ADD_LAT + 3;

  // front end states
  localparam [2:0] AC_IDLE = 3'd0;
  localparam [2:0] AC_SEL = 3'd1;
  localparam [2:0] AC_WAIT = 3'd2;
  localparam [2:0] AC_LOAD = 3'd3;
  localparam [2:0] AC_ACC = 3'd4;
  localparam [2:0] AC_DRAIN = 3'd5;
  localparam [2:0] AC_HOLD = 3'd6;

  // iteration
  localparam [1:0] JB_IDLE = 2'd0;
  localparam [1:0] JB_RUN = 2'd1;
  localparam [1:0] JB_FIN = 2'd2;
  localparam [1:0] JB_CHECK = 2'd3;


  input clk;
  input rst_n;
  input ctl_user_start;
  input [UST_ITER_W-1:0] ctl_user_iter;
  input [DIM_W-1:0] ctl_job_k;
  input [DIM_W-1:0] ctl_job_l;
  /* verilator lint_off UNUSEDSIGNAL */
  // rows are taken per user, so the job total is not needed
  input [DIM_W-1:0] ctl_job_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input [W-1:0] ctl_job_thr;
  input [3*UST_K_MAX-1:0] ctl_user_nrx;
  input [2*UST_K_MAX-1:0] ctl_user_nstr;
  input [DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input [W*UST_K_MAX-1:0] ctl_user_alpha;
  input [W*UST_K_MAX-1:0] ctl_user_sigma2;
  input [USER_W*UST_L_MAX-1:0] ctl_layer_user;
  input [DIM_W-1:0] mac_hv_rows;
  output user_mem_req;
  output [2:0] user_mem_region;
  output user_mem_buf;
  output user_mem_col;
  output [UST_IDX_W-1:0] user_mem_major;
  output [UST_IDX_W-1:0] user_mem_minor;
  /* verilator lint_off UNUSEDSIGNAL */
  // lanes past L_max carry nothing for this unit
  input [CW*UST_LANES-1:0] mem_user_mem_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input mac_t_req;
  /* verilator lint_off UNUSEDSIGNAL */
  // layer and row indices are wider than L_max needs
  input [UST_LAYER_W-1:0] mac_t_layer;
  input [1:0] mac_t_col;
  input chol_d_req;
  input [UST_LAYER_W-1:0] chol_d_row;
  /* verilator lint_on UNUSEDSIGNAL */
  input [D_SHIFT_W-1:0] pwr_d_shift;
  output reg [CW-1:0] user_t_data;
  output reg [D_W-1:0] user_d_data;
  output reg user_done;
  output reg [W-1:0] user_wsr;
  output reg user_guard_fail;
  output reg user_converged;
  output reg user_numeric;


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

  // Largest of four exponents. Each is compared with every other and the largest, the first of
  // equal ones, is selected, so a level costs one compare and a select.
  function [UST_EXP_W-1:0] peak4;
    input [4*UST_EXP_W-1:0] exps;
    reg [UST_EXP_W-1:0] exp0;
    reg [UST_EXP_W-1:0] exp1;
    reg [UST_EXP_W-1:0] exp2;
    reg [UST_EXP_W-1:0] exp3;
    reg ge01;
    reg ge02;
    reg ge03;
    reg ge12;
    reg ge13;
    reg ge23;
    begin
      exp0 = exps[0+:UST_EXP_W];
      exp1 = exps[UST_EXP_W+:UST_EXP_W];
      exp2 = exps[2*UST_EXP_W+:UST_EXP_W];
      exp3 = exps[3*UST_EXP_W+:UST_EXP_W];
      ge01 = (exp0 >= exp1);
      ge02 = (exp0 >= exp2);
      ge03 = (exp0 >= exp3);
      ge12 = (exp1 >= exp2);
      ge13 = (exp1 >= exp3);
      ge23 = (exp2 >= exp3);
      peak4 = ({UST_EXP_W{ge01 & ge02 & ge03}} & exp0) |
          ({UST_EXP_W{~ge01 & ge12 & ge13}} & exp1) |
          ({UST_EXP_W{~ge02 & ~ge12 & ge23}} & exp2) |
          ({UST_EXP_W{~ge03 & ~ge13 & ~ge23}} & exp3);
    end
  endfunction

  // -s_k from the biased exponents E of sigma_k^2 and H of the largest part of the user's rows.
  // With c = ceil(E / 2) the five terms of s_k are c - 64, H - 123, c - 14, H - 187 and c - 1,
  // which set it in turn as H rises past c + 59, c + 109, c + 173 and c + 186. An all-zero user
  // has H = 0, below the first bound. The bounds rise, so two adjacent compares select a term.
  function [7:0] noise_shift;
    input [UST_EXP_W-1:0] noise_exp;
    input [UST_EXP_W-1:0] peak_exp;
    reg [UST_EXP_W-1:0] half;
    reg [UST_EXP_W:0] peak;
    reg [UST_EXP_W:0] base;
    reg below_first;
    reg below_second;
    reg below_third;
    reg below_fourth;
    begin
      half = {1'b0, noise_exp[UST_EXP_W-1:1]} + {{(UST_EXP_W - 1) {1'b0}}, noise_exp[0]};
      peak = {1'b0, peak_exp};
      base = {1'b0, half};
      below_first = (peak <= base + 9'd59);
      below_second = (peak < base + 9'd109);
      below_third = (peak <= base + 9'd173);
      below_fourth = (peak <= base + 9'd186);
      noise_shift = ({8{below_first}} & (8'd64 - half)) |
          ({8{~below_first & below_second}} & (8'd123 - peak_exp)) |
          ({8{~below_second & below_third}} & (8'd14 - half)) |
          ({8{~below_third & below_fourth}} & (8'd187 - peak_exp)) |
          ({8{~below_fourth}} & (8'd1 - half));
    end
  endfunction

  // a_k = (E - 125) / 2 or (E - 126) / 2, whichever is whole, from the biased exponent E of
  // alpha_k, so that alpha_k 4^-a_k lies in [1/4, 1)
  function [WEIGHT_SHIFT_W-1:0] weight_shift;
    input [UST_EXP_W-1:0] alpha_exp;
    begin
      weight_shift = {1'b0, alpha_exp[UST_EXP_W-1:1]} +
          {{(WEIGHT_SHIFT_W - 1) {1'b0}}, alpha_exp[0]} - 8'd63;
    end
  endfunction

  // x 2^shift, flushing below the wide range and saturating above it
  function [W-1:0] pow2_scale;
    input [W-1:0] x;
    input [D_SHIFT_W-1:0] shift;
    reg [UST_EXP_W-1:0] exp_in;
    reg [  D_SHIFT_W:0] exp_out;
    begin
      exp_in  = x[W-2:FW];
      exp_out = {{(D_SHIFT_W + 1 - UST_EXP_W) {1'b0}}, exp_in} + {shift[D_SHIFT_W-1], shift};
      if (exp_in == {UST_EXP_W{1'b0}} || exp_out[D_SHIFT_W] || exp_out == {(D_SHIFT_W + 1) {1'b0}})
      begin
        pow2_scale = {W{1'b0}};
      end else if (exp_in == EXP_SAT || exp_out >= {{(D_SHIFT_W + 1 - UST_EXP_W) {1'b0}}, EXP_SAT})
      begin
        pow2_scale = {x[W-1], EXP_SAT, {FW{1'b0}}};
      end else begin
        pow2_scale = {x[W-1], exp_out[UST_EXP_W-1:0], x[FW-1:0]};
      end
    end
  endfunction

  function [CW-1:0] pow2_scale_complex;
    input [CW-1:0] z;
    input [D_SHIFT_W-1:0] shift;
    begin
      pow2_scale_complex = {pow2_scale(z[CW-1:W], shift), pow2_scale(z[W-1:0], shift)};
    end
  endfunction

  function [3:0] pair_count;
    input [2:0] nrx;
    begin
      case (nrx)
        3'd1: pair_count = 4'd1;
        3'd2: pair_count = 4'd3;
        3'd3: pair_count = 4'd6;
        default: pair_count = 4'd10;
      endcase
    end
  endfunction

  function [3:0] pair_rows;
    input [3:0] pair;
    begin
      case (pair)
        4'd0: pair_rows = {2'd0, 2'd0};
        4'd1: pair_rows = {2'd1, 2'd0};
        4'd2: pair_rows = {2'd1, 2'd1};
        4'd3: pair_rows = {2'd2, 2'd0};
        4'd4: pair_rows = {2'd2, 2'd1};
        4'd5: pair_rows = {2'd2, 2'd2};
        4'd6: pair_rows = {2'd3, 2'd0};
        4'd7: pair_rows = {2'd3, 2'd1};
        4'd8: pair_rows = {2'd3, 2'd2};
        default: pair_rows = {2'd3, 2'd3};
      endcase
    end
  endfunction

  // front end state
  reg [2:0] acc_state;
  reg [USER_W-1:0] acc_user;
  reg acc_half;
  reg acc_two;
  reg acc_last;
  reg acc_partial;
  reg acc_done;
  reg [2:0] acc_nrx_a;
  reg [2:0] acc_nrx_b;
  reg acc_d2_a;
  reg acc_d2_b;
  reg [DIM_W-1:0] acc_row0;
  reg [LAYER_W-1:0] acc_layer0_a;
  reg [LAYER_W-1:0] acc_layer0_b;
  reg [3:0] load_count;
  reg [DIM_W-1:0] acc_layer;
  reg [2:0] acc_slot;
  reg [4:0] drain_count;
  reg acc_first;
  reg [UST_EXP_W-1:0] acc_peak_a;
  reg [UST_EXP_W-1:0] acc_peak_b;
  reg [7:0] acc_shift_a;
  reg [7:0] acc_shift_b;
  reg [UST_L_MAX-1:0] load_live;
  reg [7:0] user_shift[0:UST_K_MAX-1];

  // group handed from the front end to a core
  reg [CTX-1:0] group_valid;
  reg [CTX-1:0] group_d2;
  reg [LAYER_W*CTX-1:0] group_layer0;
  reg [W*CTX-1:0] group_alpha;
  reg [W*CTX-1:0] group_sigma2;

  // iteration state
  reg [1:0] job_state;
  reg user_iter_ge2;

  wire core0_idle;
  wire core1_idle;
  wire core0_done;
  wire core_any_idle = core0_idle || core1_idle;
  wire user_go = ctl_user_start && (job_state == JB_IDLE);
  wire group_ready = (acc_state == AC_HOLD);
  // the last group is split over both cores when it holds two users and both are free, to
  // shorten the tail after the last HV pass. earlier groups stay whole, so a core is still
  // free when the next pass delivers its rows.
  wire group_split = acc_last && !acc_partial && (group_valid == 4'b0011) && core0_idle &&
      core1_idle;
  wire take0 = group_ready && core0_idle && (job_state == JB_RUN);
  wire take1 = group_ready && core1_idle && (!core0_idle || group_split) && (job_state == JB_RUN);
  wire take = take0 || take1;
  wire [CTX-1:0] take0_valid = group_split ? 4'b0001 : group_valid;
  wire [CTX-1:0] take1_valid = group_split ? 4'b0010 : group_valid;
  wire fin_go = (job_state == JB_RUN) && acc_done && core0_idle && core1_idle;

  // the pair of users in the front end
  wire [USER_W-1:0] user_b = acc_user + 1'b1;
  wire [CTX_W-1:0] ctx_a = {acc_half, 1'b0};
  wire [CTX_W-1:0] ctx_b = {acc_half, 1'b1};
  wire [DIM_W:0] users_next = {1'b0, {{(DIM_W - USER_W) {1'b0}}, acc_user}} +
      {{(DIM_W - 1) {1'b0}}, 2'd2};
  wire sel_two = (users_next <= {1'b0, ctl_job_k});

  // the second user's index wraps past K_max only when there is no second user
  wire [USER_SEL_W-1:0] sel_a = acc_user[USER_SEL_W-1:0];
  wire [USER_SEL_W-1:0] sel_b = user_b[USER_SEL_W-1:0];
  wire [2:0] sel_nrx_a = ctl_user_nrx[3*sel_a+:3];
  wire [2:0] sel_nrx_b = ctl_user_nrx[3*sel_b+:3];
  wire [1:0] sel_nstr_a = ctl_user_nstr[2*sel_a+:2];
  wire [1:0] sel_nstr_b = ctl_user_nstr[2*sel_b+:2];
  wire [DIM_W-1:0] sel_row0 = ctl_user_row0[DIM_W*sel_a+:DIM_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // layers and rows of a valid job stay below L_max and N_max
  wire [DIM_W-1:0] sel_layer0_a = ctl_user_layer0[DIM_W*sel_a+:DIM_W];
  wire [DIM_W-1:0] sel_layer0_b = ctl_user_layer0[DIM_W*sel_b+:DIM_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W-1:0] sel_alpha_a = ctl_user_alpha[W*sel_a+:W];
  wire [W-1:0] sel_alpha_b = ctl_user_alpha[W*sel_b+:W];
  wire [W-1:0] sel_sigma2_a = ctl_user_sigma2[W*sel_a+:W];
  wire [W-1:0] sel_sigma2_b = ctl_user_sigma2[W*sel_b+:W];
  wire acc_init = (acc_state == AC_SEL);
  wire [LAYER_W-1:0] acc_layer1_a = acc_layer0_a + 1'b1;
  wire [LAYER_W-1:0] acc_layer1_b = acc_layer0_b + 1'b1;

  // row load, user a into the first row buffer and user b into the second
  reg [UST_RD_LAT-1:0] load_vld_pipe;
  reg [3*UST_RD_LAT-1:0] load_row_pipe;
  wire [3:0] load_total = {1'b0, acc_nrx_a} + (acc_two ? {1'b0, acc_nrx_b} : 4'd0);
  wire [DIM_W:0] acc_rows_end = {1'b0, acc_row0} + {{(DIM_W - 3) {1'b0}}, load_total};
  wire acc_rows_ready = ({1'b0, mac_hv_rows} >= acc_rows_end);
  wire load_issue = (acc_state == AC_LOAD) && (load_count != load_total);
  wire load_to_b = (load_count >= {1'b0, acc_nrx_a});
  wire [1:0] load_b_row = load_count[1:0] - acc_nrx_a[1:0];
  wire [2:0] load_slot = load_to_b ? {1'b1, load_b_row} : {1'b0, load_count[1:0]};
  wire load_capture = load_vld_pipe[UST_RD_LAT-1];
  wire [2:0] load_capture_row = load_row_pipe[3*UST_RD_LAT-1-:3];
  wire load_done = (acc_state == AC_LOAD) && !load_issue && (load_vld_pipe == {UST_RD_LAT{1'b0}});

  // Largest biased exponent among the parts of the captured row and the peak of its user so far.
  // Lanes from L up hold stale data and are masked. A zero part adds nothing, and a saturated
  // one counts as 2^128.
  wire [UST_EXP_W*2*UST_L_MAX-1:0] load_part_exp;
  wire [UST_EXP_W*PEAK_MID-1:0] load_mid_exp;
  wire [UST_EXP_W*4*PEAK_TOP-1:0] load_mid_wide;
  wire [UST_EXP_W*PEAK_TOP-1:0] load_top_exp;
  wire [UST_EXP_W-1:0] load_user_peak = load_capture_row[2] ? acc_peak_b : acc_peak_a;
  wire [UST_EXP_W-1:0] load_peak = peak4(
      {{((3 - PEAK_TOP) * UST_EXP_W) {1'b0}}, load_top_exp, load_user_peak}
  );
  genvar peak_part;

  generate
    for (peak_part = 0; peak_part < 2 * UST_L_MAX; peak_part = peak_part + 1) begin : g_peak_part
      assign load_part_exp[UST_EXP_W*peak_part+:UST_EXP_W] = load_live[peak_part/2] ?
          mem_user_mem_rdata[W*peak_part+FW+:UST_EXP_W] : {UST_EXP_W{1'b0}};
    end
    for (peak_part = 0; peak_part < PEAK_MID; peak_part = peak_part + 1) begin : g_peak_mid
      assign load_mid_exp[UST_EXP_W*peak_part+:UST_EXP_W] = peak4(
          load_part_exp[4*UST_EXP_W*peak_part+:4*UST_EXP_W]
      );
    end
    for (peak_part = 0; peak_part < 4 * PEAK_TOP; peak_part = peak_part + 1) begin : g_peak_wide
      if (peak_part < PEAK_MID) begin : g_mid
        assign load_mid_wide[UST_EXP_W*peak_part+:UST_EXP_W] =
            load_mid_exp[UST_EXP_W*peak_part+:UST_EXP_W];
      end else begin : g_pad
        assign load_mid_wide[UST_EXP_W*peak_part+:UST_EXP_W] = {UST_EXP_W{1'b0}};
      end
    end
    for (peak_part = 0; peak_part < PEAK_TOP; peak_part = peak_part + 1) begin : g_peak_top
      assign load_top_exp[UST_EXP_W*peak_part+:UST_EXP_W] = peak4(
          load_mid_wide[4*UST_EXP_W*peak_part+:4*UST_EXP_W]
      );
    end
  endgenerate

  // shift of each user of the pair, and its noise power scaled once the shift is known
  wire [7:0] load_shift_a = noise_shift(group_sigma2[W*ctx_a+FW+:UST_EXP_W], acc_peak_a);
  wire [7:0] load_shift_b = noise_shift(group_sigma2[W*ctx_b+FW+:UST_EXP_W], acc_peak_b);
  wire [D_SHIFT_W-1:0] acc_noise_shift_a = {acc_shift_a[7], acc_shift_a, 1'b0};
  wire [D_SHIFT_W-1:0] acc_noise_shift_b = {acc_shift_b[7], acc_shift_b, 1'b0};
  wire [W-1:0] acc_noise_a = pow2_scale(group_sigma2[W*ctx_a+:W], acc_noise_shift_a);
  wire [W-1:0] acc_noise_b = pow2_scale(group_sigma2[W*ctx_b+:W], acc_noise_shift_b);
  wire [D_SHIFT_W-1:0] lane_shift_a = {{(D_SHIFT_W - 8) {acc_shift_a[7]}}, acc_shift_a};
  wire [D_SHIFT_W-1:0] lane_shift_b = {{(D_SHIFT_W - 8) {acc_shift_b[7]}}, acc_shift_b};

  // The request and its row leave from registers, formed a cycle ahead from the next load
  // count, because the memory decodes the row straight into the banks of its staging region.
  // acc_row0 and load_total are settled from AC_WAIT on.
  reg load_req_q;
  reg [UST_IDX_W-1:0] load_major_q;
  wire load_start = (acc_state == AC_WAIT) && acc_rows_ready;
  wire [3:0] load_count_next = (acc_state == AC_WAIT) ? 4'd0 :
      load_count + {3'd0, load_issue && (acc_state == AC_LOAD)};
  wire [DIM_W-1:0] load_row0_next = acc_init ? sel_row0 : acc_row0;
  /* verilator lint_off UNUSEDSIGNAL */
  // rows of a valid job stay below N_max
  wire [DIM_W-1:0] load_major_next = load_row0_next + {{(DIM_W - 4) {1'b0}}, load_count_next};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_q <= 1'b0;
    end else begin
      load_req_q <= (load_start && (load_total != 4'd0)) ||
          (load_issue && (load_count + 4'd1 != load_total));
    end
  end

  always @(posedge clk) begin
    load_major_q <= load_major_next[UST_IDX_W-1:0];
  end

  assign user_mem_req = load_req_q;
  assign user_mem_region = UST_RGN_HVS;
  assign user_mem_buf = 1'b0;
  assign user_mem_col = 1'b0;
  assign user_mem_major = load_major_q;
  assign user_mem_minor = {UST_IDX_W{1'b0}};

  // accumulation of R', two pairs a cycle for each user of the pair
  wire [3:0] acc_pairs_a = pair_count(acc_nrx_a);
  wire [3:0] acc_pairs_b = pair_count(acc_nrx_b);
  wire [3:0] acc_pair0 = {acc_slot, 1'b0};
  wire [3:0] acc_pair1 = {acc_slot, 1'b1};
  wire [3:0] acc_rows0 = pair_rows(acc_pair0);
  wire [3:0] acc_rows1 = pair_rows(acc_pair1);
  wire [LAYER_W-1:0] acc_layer_idx = acc_layer[LAYER_W-1:0];
  wire [USER_W-1:0] acc_layer_user = ctl_layer_user[USER_W*acc_layer_idx+:USER_W];
  wire acc_in = (acc_state == AC_ACC);
  wire acc_end = acc_in && (acc_layer >= ctl_job_l);
  wire acc_own_a = (acc_layer_user == acc_user);
  wire acc_own_b = (acc_layer_user == user_b);
  wire acc_run_a = acc_in && !acc_end && !acc_own_a;
  wire acc_run_b = acc_in && !acc_end && acc_two && !acc_own_b;
  wire acc_issue0 = acc_run_a && (acc_pair0 < acc_pairs_a);
  wire acc_issue1 = acc_run_a && (acc_pair1 < acc_pairs_a);
  wire acc_issue2 = acc_run_b && (acc_pair0 < acc_pairs_b);
  wire acc_issue3 = acc_run_b && (acc_pair1 < acc_pairs_b);

  // odd layers run on a second set of lanes into sums of their own, so two layers pass in a
  // period, and the cores add the two sums
  wire [LAYER_W-1:0] acc_odd_idx = {acc_layer[LAYER_W-1:1], 1'b1};
  wire [DIM_W-1:0] acc_odd_layer = {acc_layer[DIM_W-1:1], 1'b1};
  wire [USER_W-1:0] acc_odd_user = ctl_layer_user[USER_W*acc_odd_idx+:USER_W];
  wire acc_odd_live = (acc_odd_layer < ctl_job_l);
  wire acc_odd_own_a = (acc_odd_user == acc_user);
  wire acc_odd_own_b = (acc_odd_user == user_b);
  wire acc_odd_run_a = acc_in && !acc_end && acc_odd_live && !acc_odd_own_a;
  wire acc_odd_run_b = acc_in && !acc_end && acc_odd_live && acc_two && !acc_odd_own_b;
  wire acc_issue4 = acc_odd_run_a && (acc_pair0 < acc_pairs_a);
  wire acc_issue5 = acc_odd_run_a && (acc_pair1 < acc_pairs_a);
  wire acc_issue6 = acc_odd_run_b && (acc_pair0 < acc_pairs_b);
  wire acc_issue7 = acc_odd_run_b && (acc_pair1 < acc_pairs_b);
  wire acc_skip = acc_own_a && (acc_odd_own_a || !acc_odd_live) && !acc_two;
  wire acc_layer_done = acc_in && !acc_end && (acc_skip || (acc_slot == ACC_PERIOD - 3'd1));
  wire acc_group_end = acc_half || acc_last;

  // front end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state <= AC_IDLE;
      acc_user <= {USER_W{1'b0}};
      acc_half <= 1'b0;
      acc_two <= 1'b0;
      acc_last <= 1'b0;
      acc_partial <= 1'b0;
      acc_done <= 1'b0;
      load_count <= 4'd0;
      acc_layer <= {DIM_W{1'b0}};
      acc_slot <= 3'd0;
      drain_count <= 5'd0;
      group_valid <= {CTX{1'b0}};
      acc_first <= 1'b0;
    end else begin
      acc_first <= load_done;
      case (acc_state)
        AC_IDLE: begin
          if (user_go) begin
            acc_state <= AC_SEL;
            acc_user <= {USER_W{1'b0}};
            acc_half <= 1'b0;
            acc_done <= 1'b0;
            group_valid <= {CTX{1'b0}};
          end
        end
        AC_SEL: begin
          acc_two <= sel_two;
          acc_last <= (users_next >= {1'b0, ctl_job_k});
          group_valid[ctx_a] <= 1'b1;
          group_valid[ctx_b] <= sel_two;
          acc_state <= AC_WAIT;
        end
        AC_WAIT: begin
          load_count <= 4'd0;
          // an idle core takes the pair already summed rather than wait for more rows
          if (acc_rows_ready) begin
            acc_state <= AC_LOAD;
          end else if (acc_half && core_any_idle) begin
            acc_state <= AC_DRAIN;
            acc_partial <= 1'b1;
            drain_count <= 5'd0;
            group_valid[ctx_a] <= 1'b0;
            group_valid[ctx_b] <= 1'b0;
          end
        end
        AC_LOAD: begin
          if (load_issue) begin
            load_count <= load_count + 4'd1;
          end else if (load_vld_pipe == {UST_RD_LAT{1'b0}}) begin
            acc_state <= AC_ACC;
            acc_layer <= {DIM_W{1'b0}};
            acc_slot  <= 3'd0;
          end
        end
        AC_ACC: begin
          if (acc_end) begin
            if (acc_group_end) begin
              acc_state   <= AC_DRAIN;
              drain_count <= 5'd0;
            end else begin
              acc_state <= AC_SEL;
              acc_user  <= acc_user + {{(USER_W - 2) {1'b0}}, 2'd2};
              acc_half  <= 1'b1;
            end
          end else if (acc_layer_done) begin
            acc_layer <= acc_layer + {{(DIM_W - 2) {1'b0}}, 2'd2};
            acc_slot  <= 3'd0;
          end else begin
            acc_slot <= acc_slot + 3'd1;
          end
        end
        AC_DRAIN: begin
          drain_count <= drain_count + 5'd1;
          if (drain_count == DRAIN_CYCLES) acc_state <= AC_HOLD;
        end
        AC_HOLD: begin
          if (take) begin
            group_valid <= {CTX{1'b0}};
            acc_partial <= 1'b0;
            acc_half <= 1'b0;
            if (acc_partial) begin
              acc_state <= AC_SEL;
            end else if (acc_last) begin
              acc_state <= AC_IDLE;
              acc_done  <= 1'b1;
            end else begin
              acc_state <= AC_SEL;
              acc_user  <= acc_user + {{(USER_W - 2) {1'b0}}, 2'd2};
            end
          end
        end
        default: acc_state <= AC_IDLE;
      endcase
    end
  end

  // context of the pair in the front end, and its group entries
  integer live_lane;

  always @(posedge clk) begin
    if (acc_init) begin
      acc_nrx_a <= sel_nrx_a;
      acc_nrx_b <= sel_nrx_b;
      acc_d2_a <= (sel_nstr_a == 2'd2);
      acc_d2_b <= (sel_nstr_b == 2'd2);
      acc_row0 <= sel_row0;
      acc_layer0_a <= sel_layer0_a[LAYER_W-1:0];
      acc_layer0_b <= sel_layer0_b[LAYER_W-1:0];
      group_d2[ctx_a] <= (sel_nstr_a == 2'd2);
      group_d2[ctx_b] <= (sel_nstr_b == 2'd2);
      group_layer0[LAYER_W*ctx_a+:LAYER_W] <= sel_layer0_a[LAYER_W-1:0];
      group_layer0[LAYER_W*ctx_b+:LAYER_W] <= sel_layer0_b[LAYER_W-1:0];
      group_alpha[W*ctx_a+:W] <= sel_alpha_a;
      group_alpha[W*ctx_b+:W] <= sel_alpha_b;
      group_sigma2[W*ctx_a+:W] <= sel_sigma2_a;
      group_sigma2[W*ctx_b+:W] <= sel_sigma2_b;
      for (live_lane = 0; live_lane < UST_L_MAX; live_lane = live_lane + 1) begin
        load_live[live_lane] <= (live_lane < ctl_job_l);
      end
    end
    if (acc_first) begin
      group_sigma2[W*ctx_a+:W] <= acc_noise_a;
      group_sigma2[W*ctx_b+:W] <= acc_noise_b;
    end

    // largest part of each user's rows, and the shifts once the last row is in
    if (acc_init) begin
      acc_peak_a <= {UST_EXP_W{1'b0}};
      acc_peak_b <= {UST_EXP_W{1'b0}};
    end else if (load_capture && load_capture_row[2]) begin
      acc_peak_b <= load_peak;
    end else if (load_capture) begin
      acc_peak_a <= load_peak;
    end
    if (load_done) begin
      acc_shift_a <= load_shift_a;
      acc_shift_b <= load_shift_b;
      user_shift[sel_a] <= load_shift_a;
      if (acc_two) user_shift[sel_b] <= load_shift_b;
    end
  end

  // row buffers of the two users and the accumulators of the group being filled
  reg [CW-1:0] user_rowbuf_a[0:ROWBUF_DEPTH-1];
  reg [CW-1:0] user_rowbuf_b[0:ROWBUF_DEPTH-1];
  reg [CW-1:0] acc_r[0:CTX*16-1];
  reg [CW-1:0] acc_o[0:CTX*16-1];
  reg [CW-1:0] acc_x[0:CTX*8-1];

  wire [CTX_W+3:0] lane_read_tag[0:7];
  wire lane_wb[0:7];
  wire [CTX_W+3:0] lane_wb_tag[0:7];
  wire [CW-1:0] lane_wb_data[0:7];

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane0 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue0),
      .lane_a(pow2_scale_complex(user_rowbuf_a[{acc_rows0[3:2], acc_layer_idx}], lane_shift_a)),
      .lane_b(pow2_scale_complex(user_rowbuf_a[{acc_rows0[1:0], acc_layer_idx}], lane_shift_a)),
      .lane_tag({ctx_a, acc_pair0}),
      .lane_read_tag(lane_read_tag[0]),
      .lane_acc(acc_r[lane_read_tag[0]]),
      .lane_wb(lane_wb[0]),
      .lane_wb_tag(lane_wb_tag[0]),
      .lane_wb_data(lane_wb_data[0])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane1 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue1),
      .lane_a(pow2_scale_complex(user_rowbuf_a[{acc_rows1[3:2], acc_layer_idx}], lane_shift_a)),
      .lane_b(pow2_scale_complex(user_rowbuf_a[{acc_rows1[1:0], acc_layer_idx}], lane_shift_a)),
      .lane_tag({ctx_a, acc_pair1}),
      .lane_read_tag(lane_read_tag[1]),
      .lane_acc(acc_r[lane_read_tag[1]]),
      .lane_wb(lane_wb[1]),
      .lane_wb_tag(lane_wb_tag[1]),
      .lane_wb_data(lane_wb_data[1])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane2 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue2),
      .lane_a(pow2_scale_complex(user_rowbuf_b[{acc_rows0[3:2], acc_layer_idx}], lane_shift_b)),
      .lane_b(pow2_scale_complex(user_rowbuf_b[{acc_rows0[1:0], acc_layer_idx}], lane_shift_b)),
      .lane_tag({ctx_b, acc_pair0}),
      .lane_read_tag(lane_read_tag[2]),
      .lane_acc(acc_r[lane_read_tag[2]]),
      .lane_wb(lane_wb[2]),
      .lane_wb_tag(lane_wb_tag[2]),
      .lane_wb_data(lane_wb_data[2])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane3 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue3),
      .lane_a(pow2_scale_complex(user_rowbuf_b[{acc_rows1[3:2], acc_layer_idx}], lane_shift_b)),
      .lane_b(pow2_scale_complex(user_rowbuf_b[{acc_rows1[1:0], acc_layer_idx}], lane_shift_b)),
      .lane_tag({ctx_b, acc_pair1}),
      .lane_read_tag(lane_read_tag[3]),
      .lane_acc(acc_r[lane_read_tag[3]]),
      .lane_wb(lane_wb[3]),
      .lane_wb_tag(lane_wb_tag[3]),
      .lane_wb_data(lane_wb_data[3])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane4 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue4),
      .lane_a(pow2_scale_complex(user_rowbuf_a[{acc_rows0[3:2], acc_odd_idx}], lane_shift_a)),
      .lane_b(pow2_scale_complex(user_rowbuf_a[{acc_rows0[1:0], acc_odd_idx}], lane_shift_a)),
      .lane_tag({ctx_a, acc_pair0}),
      .lane_read_tag(lane_read_tag[4]),
      .lane_acc(acc_o[lane_read_tag[4]]),
      .lane_wb(lane_wb[4]),
      .lane_wb_tag(lane_wb_tag[4]),
      .lane_wb_data(lane_wb_data[4])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane5 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue5),
      .lane_a(pow2_scale_complex(user_rowbuf_a[{acc_rows1[3:2], acc_odd_idx}], lane_shift_a)),
      .lane_b(pow2_scale_complex(user_rowbuf_a[{acc_rows1[1:0], acc_odd_idx}], lane_shift_a)),
      .lane_tag({ctx_a, acc_pair1}),
      .lane_read_tag(lane_read_tag[5]),
      .lane_acc(acc_o[lane_read_tag[5]]),
      .lane_wb(lane_wb[5]),
      .lane_wb_tag(lane_wb_tag[5]),
      .lane_wb_data(lane_wb_data[5])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane6 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue6),
      .lane_a(pow2_scale_complex(user_rowbuf_b[{acc_rows0[3:2], acc_odd_idx}], lane_shift_b)),
      .lane_b(pow2_scale_complex(user_rowbuf_b[{acc_rows0[1:0], acc_odd_idx}], lane_shift_b)),
      .lane_tag({ctx_b, acc_pair0}),
      .lane_read_tag(lane_read_tag[6]),
      .lane_acc(acc_o[lane_read_tag[6]]),
      .lane_wb(lane_wb[6]),
      .lane_wb_tag(lane_wb_tag[6]),
      .lane_wb_data(lane_wb_data[6])
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane7 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue7),
      .lane_a(pow2_scale_complex(user_rowbuf_b[{acc_rows1[3:2], acc_odd_idx}], lane_shift_b)),
      .lane_b(pow2_scale_complex(user_rowbuf_b[{acc_rows1[1:0], acc_odd_idx}], lane_shift_b)),
      .lane_tag({ctx_b, acc_pair1}),
      .lane_read_tag(lane_read_tag[7]),
      .lane_acc(acc_o[lane_read_tag[7]]),
      .lane_wb(lane_wb[7]),
      .lane_wb_tag(lane_wb_tag[7]),
      .lane_wb_data(lane_wb_data[7])
  );

  wire [CW*UST_L_MAX-1:0] load_lanes = mem_user_mem_rdata[CW*UST_L_MAX-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_vld_pipe <= {UST_RD_LAT{1'b0}};
    end else begin
      load_vld_pipe <= {load_vld_pipe[UST_RD_LAT-2:0], load_issue};
    end
  end

  integer pair_idx;
  integer entry;
  integer lane;
  integer wb_lane;

  always @(posedge clk) begin
    load_row_pipe <= {load_row_pipe[3*UST_RD_LAT-4:0], load_slot};

    if (acc_init) begin
      for (pair_idx = 0; pair_idx < 16; pair_idx = pair_idx + 1) begin
        acc_r[{ctx_a, pair_idx[3:0]}] <= {CW{1'b0}};
        acc_r[{ctx_b, pair_idx[3:0]}] <= {CW{1'b0}};
      end
      for (pair_idx = 0; pair_idx < 8; pair_idx = pair_idx + 1) begin
        acc_x[{ctx_a, pair_idx[2:0]}] <= {CW{1'b0}};
        acc_x[{ctx_b, pair_idx[2:0]}] <= {CW{1'b0}};
      end
      for (pair_idx = 0; pair_idx < 16; pair_idx = pair_idx + 1) begin
        acc_o[{ctx_a, pair_idx[3:0]}] <= {CW{1'b0}};
        acc_o[{ctx_b, pair_idx[3:0]}] <= {CW{1'b0}};
      end
    end

    // Rows are held unscaled until the pair's shifts are known, as the last row arrives. The
    // lanes scale their operands, and the first cycle of AC_ACC scales the own-layer entries
    // in place and starts the diagonal sums from the scaled noise power. A lane reads its sum
    // UST_CMUL_LAT + 1 cycles after issue, so the diagonal is in place first.
    if (acc_first) begin
      acc_r[{ctx_a, 4'd0}] <= {{W{1'b0}}, acc_noise_a};
      acc_r[{ctx_a, 4'd2}] <= {{W{1'b0}}, acc_noise_a};
      acc_r[{ctx_a, 4'd5}] <= {{W{1'b0}}, acc_noise_a};
      acc_r[{ctx_a, 4'd9}] <= {{W{1'b0}}, acc_noise_a};
      acc_r[{ctx_b, 4'd0}] <= {{W{1'b0}}, acc_noise_b};
      acc_r[{ctx_b, 4'd2}] <= {{W{1'b0}}, acc_noise_b};
      acc_r[{ctx_b, 4'd5}] <= {{W{1'b0}}, acc_noise_b};
      acc_r[{ctx_b, 4'd9}] <= {{W{1'b0}}, acc_noise_b};
      for (entry = 0; entry < 8; entry = entry + 1) begin
        acc_x[{ctx_a, entry[2:0]}] <= pow2_scale_complex(acc_x[{ctx_a, entry[2:0]}], lane_shift_a);
        acc_x[{ctx_b, entry[2:0]}] <= pow2_scale_complex(acc_x[{ctx_b, entry[2:0]}], lane_shift_b);
      end
    end
    for (wb_lane = 0; wb_lane < 4; wb_lane = wb_lane + 1) begin
      if (lane_wb[wb_lane]) acc_r[lane_wb_tag[wb_lane]] <= lane_wb_data[wb_lane];
      if (lane_wb[wb_lane+4]) acc_o[lane_wb_tag[wb_lane+4]] <= lane_wb_data[wb_lane+4];
    end

    if (load_capture) begin
      for (lane = 0; lane < UST_L_MAX; lane = lane + 1) begin
        if (load_capture_row[2]) begin
          user_rowbuf_b[{load_capture_row[1:0], lane[LAYER_W-1:0]}] <= load_lanes[CW*lane+:CW];
        end else begin
          user_rowbuf_a[{load_capture_row[1:0], lane[LAYER_W-1:0]}] <= load_lanes[CW*lane+:CW];
        end
      end
      if (load_capture_row[2]) begin
        acc_x[{ctx_b, load_capture_row[1:0], 1'b0}] <= load_lanes[CW*acc_layer0_b+:CW];
        acc_x[{
          ctx_b, load_capture_row[1:0], 1'b1
        }] <= acc_d2_b ? load_lanes[CW*acc_layer1_b+:CW] : {CW{1'b0}};
      end else begin
        acc_x[{ctx_a, load_capture_row[1:0], 1'b0}] <= load_lanes[CW*acc_layer0_a+:CW];
        acc_x[{
          ctx_a, load_capture_row[1:0], 1'b1
        }] <= acc_d2_a ? load_lanes[CW*acc_layer1_a+:CW] : {CW{1'b0}};
      end
    end
  end

  // group contents for the cores
  wire [CW*R_REGS*CTX-1:0] group_r;
  wire [CW*X_REGS*CTX-1:0] group_x;
  wire [CW*R_REGS*CTX-1:0] group_o;
  genvar gctx;
  genvar greg;

  generate
    for (gctx = 0; gctx < CTX; gctx = gctx + 1) begin : g_group
      for (greg = 0; greg < R_REGS; greg = greg + 1) begin : g_r
        assign group_r[CW*(R_REGS*gctx+greg)+:CW] = acc_r[16*gctx+greg];
        assign group_o[CW*(R_REGS*gctx+greg)+:CW] = acc_o[16*gctx+greg];
      end
      for (greg = 0; greg < X_REGS; greg = greg + 1) begin : g_x
        assign group_x[CW*(X_REGS*gctx+greg)+:CW] = acc_x[8*gctx+greg];
      end
    end
  endgenerate

  // two microprogram cores, the first of which also closes the iteration
  wire core0_store;
  wire core0_t_wr;
  wire core1_t_wr;
  wire [T_ADDR_W-1:0] core0_t_addr;
  wire [T_ADDR_W-1:0] core1_t_addr;
  wire [CW-1:0] core0_t_data;
  wire [CW-1:0] core1_t_data;
  wire core0_d_wr;
  wire core1_d_wr;
  wire [LAYER_W-1:0] core0_d_addr;
  wire [LAYER_W-1:0] core1_d_addr;
  wire [D_W-1:0] core0_d_data;
  wire [D_W-1:0] core1_d_data;
  wire core0_numeric;
  wire core1_numeric;
  wire [W-1:0] core0_wsr;
  wire [W-1:0] core1_wsr;
  wire core0_thr_set;
  wire [W-1:0] core0_guard;
  wire [W-1:0] core0_lim;
  wire job_check = (job_state == JB_CHECK);

  /* verilator lint_off PINCONNECTEMPTY */
  // the second core's guard operands are never formed
  ust_user_core u_core0 (
      .clk(clk),
      .rst_n(rst_n),
      .core_clear(user_go),
      .core_thr(ctl_job_thr),
      .core_take(take0),
      .core_group_valid(take0_valid),
      .core_group_d2(group_d2),
      .core_group_layer0(group_layer0),
      .core_group_alpha(group_alpha),
      .core_group_sigma2(group_sigma2),
      .core_group_r(group_r),
      .core_group_o(group_o),
      .core_group_x(group_x),
      .core_fin(fin_go),
      .core_begin(user_go),
      .core_wsrb(core1_wsr),
      .core_save(job_check),
      .core_store_hold(1'b0),
      .core_idle(core0_idle),
      .core_done(core0_done),
      .core_store_issue(core0_store),
      .core_t_wr(core0_t_wr),
      .core_t_addr(core0_t_addr),
      .core_t_data(core0_t_data),
      .core_d_wr(core0_d_wr),
      .core_d_addr(core0_d_addr),
      .core_d_data(core0_d_data),
      .core_numeric(core0_numeric),
      .core_wsr(core0_wsr),
      .core_thr_set(core0_thr_set),
      .core_guard(core0_guard),
      .core_lim(core0_lim)
  );

  // stores of the second core wait for a cycle in which the first stores nothing
  ust_user_core u_core1 (
      .clk(clk),
      .rst_n(rst_n),
      .core_clear(user_go),
      .core_thr(ctl_job_thr),
      .core_take(take1),
      .core_group_valid(take1_valid),
      .core_group_d2(group_d2),
      .core_group_layer0(group_layer0),
      .core_group_alpha(group_alpha),
      .core_group_sigma2(group_sigma2),
      .core_group_r(group_r),
      .core_group_o(group_o),
      .core_group_x(group_x),
      .core_fin(1'b0),
      .core_begin(1'b0),
      .core_wsrb({W{1'b0}}),
      .core_save(1'b0),
      .core_store_hold(core0_store),
      .core_idle(core1_idle),
      .core_done(),
      .core_store_issue(),
      .core_t_wr(core1_t_wr),
      .core_t_addr(core1_t_addr),
      .core_t_data(core1_t_data),
      .core_d_wr(core1_d_wr),
      .core_d_addr(core1_d_addr),
      .core_d_data(core1_d_data),
      .core_numeric(core1_numeric),
      .core_wsr(core1_wsr),
      .core_thr_set(),
      .core_guard(),
      .core_lim()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // iteration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= JB_IDLE;
      user_iter_ge2 <= 1'b0;
      user_done <= 1'b0;
      user_guard_fail <= 1'b0;
      user_converged <= 1'b0;
      user_numeric <= 1'b0;
    end else begin
      user_done <= 1'b0;
      if (core0_numeric || core1_numeric) begin
        user_numeric <= 1'b1;
      end
      case (job_state)
        JB_IDLE: begin
          if (user_go) begin
            job_state <= JB_RUN;
            user_iter_ge2 <= (ctl_user_iter > {{(UST_ITER_W - 1) {1'b0}}, 1'b1});
            user_guard_fail <= 1'b0;
            user_converged <= 1'b0;
            user_numeric <= 1'b0;
          end
        end
        JB_RUN: begin
          if (fin_go) job_state <= JB_FIN;
        end
        JB_FIN: begin
          if (core0_done) job_state <= JB_CHECK;
        end
        JB_CHECK: begin
          job_state <= JB_IDLE;
          user_done <= 1'b1;
          if (user_iter_ge2) begin
            if (wide_lt(core0_wsr, core0_guard)) begin
              user_guard_fail <= 1'b1;
            end else if (core0_thr_set && !wide_lt(core0_lim, core0_wsr)) begin
              user_converged <= 1'b1;
            end
          end
        end
        default: job_state <= JB_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_check) user_wsr <= core0_wsr;
  end

  // T and D storage and read ports
  wire [CW-1:0] t_rd_data;
  wire [D_W-1:0] d_rd_data;
  reg t_rd_s1;
  reg d_rd_s1;
  reg [D_SHIFT_W-1:0] t_shift_s1;
  reg [D_SHIFT_W-1:0] d_shift_s1;

  // a_k of every user, from the job context, which holds through the job
  wire [WEIGHT_SHIFT_W*UST_K_MAX-1:0] user_weight_shift;
  genvar weight_user;

  generate
    for (weight_user = 0; weight_user < UST_K_MAX; weight_user = weight_user + 1) begin : g_weight
      assign user_weight_shift[WEIGHT_SHIFT_W*weight_user+:WEIGHT_SHIFT_W] = weight_shift(
          ctl_user_alpha[W*weight_user+FW+:UST_EXP_W]
      );
    end
  endgenerate

  // The factor of each read is formed in the request cycle, so the read data cycle holds only
  // the exponent add. T leaves scaled by 2^(a_k - s_k) of the layer's user, D by 2^(c + a_k)
  // with c from the search.
  wire [LAYER_W-1:0] t_layer = mac_t_layer[LAYER_W-1:0];
  wire [USER_SEL_W-1:0] t_user = ctl_layer_user[USER_W*t_layer+:USER_SEL_W];
  wire [WEIGHT_SHIFT_W-1:0] t_weight = user_weight_shift[WEIGHT_SHIFT_W*t_user+:WEIGHT_SHIFT_W];
  wire [7:0] t_user_shift = user_shift[t_user];
  wire [D_SHIFT_W-1:0] t_shift = {{(D_SHIFT_W - 8) {t_user_shift[7]}}, t_user_shift} +
      {{(D_SHIFT_W - WEIGHT_SHIFT_W) {t_weight[WEIGHT_SHIFT_W-1]}}, t_weight};
  wire [LAYER_W-1:0] d_layer = chol_d_row[LAYER_W-1:0];
  wire [USER_SEL_W-1:0] d_user = ctl_layer_user[USER_W*d_layer+:USER_SEL_W];
  wire [WEIGHT_SHIFT_W-1:0] d_weight = user_weight_shift[WEIGHT_SHIFT_W*d_user+:WEIGHT_SHIFT_W];
  wire [D_SHIFT_W-1:0] d_shift_sum = pwr_d_shift +
      {{(D_SHIFT_W - WEIGHT_SHIFT_W) {d_weight[WEIGHT_SHIFT_W-1]}}, d_weight};

  // A c near either end of its 10 bits can carry the sum past them. The sum is then held at
  // that end, where every part flushes or saturates as it would at the true shift.
  wire d_shift_over = (pwr_d_shift[D_SHIFT_W-1] == d_weight[WEIGHT_SHIFT_W-1]) &&
      (d_shift_sum[D_SHIFT_W-1] != pwr_d_shift[D_SHIFT_W-1]);
  wire [D_SHIFT_W-1:0] d_shift = d_shift_over ?
      {pwr_d_shift[D_SHIFT_W-1], {(D_SHIFT_W - 1) {~pwr_d_shift[D_SHIFT_W-1]}}} : d_shift_sum;

  ust_ram_1r1w #(
      .DEPTH(T_DEPTH),
      .WIDTH(CW)
  ) u_t_ram (
      .clk(clk),
      .wr_en(core0_t_wr || core1_t_wr),
      .wr_addr(core0_t_wr ? core0_t_addr : core1_t_addr),
      .wr_data(core0_t_wr ? core0_t_data : core1_t_data),
      .rd_en(mac_t_req),
      .rd_addr({mac_t_layer[LAYER_W-1:0], mac_t_col}),
      .rd_data(t_rd_data)
  );

  ust_ram_1r1w #(
      .DEPTH(UST_L_MAX),
      .WIDTH(D_W)
  ) u_d_ram (
      .clk(clk),
      .wr_en(core0_d_wr || core1_d_wr),
      .wr_addr(core0_d_wr ? core0_d_addr : core1_d_addr),
      .wr_data(core0_d_wr ? core0_d_data : core1_d_data),
      .rd_en(chol_d_req),
      .rd_addr(chol_d_row[LAYER_W-1:0]),
      .rd_data(d_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_rd_s1 <= 1'b0;
      d_rd_s1 <= 1'b0;
    end else begin
      t_rd_s1 <= mac_t_req;
      d_rd_s1 <= chol_d_req;
    end
  end

  always @(posedge clk) begin
    if (mac_t_req) t_shift_s1 <= t_shift;
    if (chol_d_req) d_shift_s1 <= d_shift;
    if (t_rd_s1) user_t_data <= pow2_scale_complex(t_rd_data, t_shift_s1);
    if (d_rd_s1) begin
      user_d_data <= {
        pow2_scale_complex(d_rd_data[D_W-1:CW], d_shift_s1),
        pow2_scale_complex(d_rd_data[CW-1:0], d_shift_s1)
      };
    end
  end

endmodule
