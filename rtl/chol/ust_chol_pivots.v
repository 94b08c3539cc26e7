module ust_chol_pivots (
    clk,
    rst_n,
    chol_start,
    chol_l,
    chol_ld_arrive,
    chol_ld_arrive_row,
    chol_ld_bdiag,
    chol_out_v,
    chol_out_kind,
    chol_out_row,
    chol_out_land,
    chol_out_next,
    chol_out_diag,
    chol_land_diag,
    chol_sum,
    chol_bk_load_scale,
    chol_bk_load_sel,
    chol_bk_load_s,
    chol_norm_y_busy,
    chol_pa_wr,
    chol_px_wr,
    chol_piv_r_valid,
    chol_piv_r_row,
    chol_vec0,
    chol_vec1,
    chol_scale_next,
    chol_sc_out,
    chol_sc_out_row,
    chol_sc_out_piv,
    chol_sc_out_x,
    chol_fwd_last,
    chol_pivot_row,
    chol_pivot_idx,
    chol_pivot_y,
    chol_pa_pend,
    chol_px_pend,
    chol_ps_pend,
    chol_ps_want,
    chol_ps_go,
    chol_ps_row,
    chol_bs_v,
    chol_fail_seen,
    chol_min_run,
    chol_max_run
);

  // the shared constants are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = UST_LAYER_W + 1;
  localparam ROW_ADDR_W = $clog2(UST_L_MAX);
  localparam LANES = UST_L_MAX + 1;
  localparam A_W = LANES * UST_CWIDE_W;
  localparam X_W = UST_L_MAX * UST_CWIDE_W;
  localparam EXP_LSB = UST_WIDE_FRAC_W;
  localparam SIGN_BIT = UST_WIDE_W - 1;
  localparam [UST_EXP_W-1:0] EXP_SAT = UST_EXP_SAT;
  localparam [UST_EXP_W-1:0] REL_SHIFT = 14;
  localparam [UST_XEXP_W-1:0] XEXP_SHIFT = UST_XEXP_BIAS - UST_EXP_BIAS;

  // op kinds and pipeline depths
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd0;
  localparam SCALE_DEPTH = UST_MUL_LAT + 1;

  input clk;
  input rst_n;
  input chol_start;
  input [IDX_W-1:0] chol_l;
  input chol_ld_arrive;
  input [IDX_W-1:0] chol_ld_arrive_row;
  input [UST_WIDE_W-1:0] chol_ld_bdiag;
  input chol_out_v;
  input [KIND_W-1:0] chol_out_kind;
  input [IDX_W-1:0] chol_out_row;
  input chol_out_land;
  input chol_out_next;
  input [UST_WIDE_W-1:0] chol_out_diag;
  input [UST_WIDE_W-1:0] chol_land_diag;
  input [A_W-1:0] chol_sum;
  input chol_bk_load_scale;
  input chol_bk_load_sel;
  // rows fit the address width, the top bit of an index goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  input [IDX_W-1:0] chol_bk_load_s;
  /* verilator lint_on UNUSEDSIGNAL */
  input chol_norm_y_busy;
  input chol_pa_wr;
  input chol_px_wr;
  output chol_piv_r_valid;
  output [IDX_W-1:0] chol_piv_r_row;
  output [A_W-1:0] chol_vec0;
  output [A_W-1:0] chol_vec1;
  output [2*UST_XWIDE_W-1:0] chol_scale_next;
  output [A_W-1:0] chol_sc_out;
  output [IDX_W-1:0] chol_sc_out_row;
  output chol_sc_out_piv;
  output chol_sc_out_x;
  output chol_fwd_last;
  output [A_W-1:0] chol_pivot_row;
  output [IDX_W-1:0] chol_pivot_idx;
  output [X_W-1:0] chol_pivot_y;
  output chol_pa_pend;
  output chol_px_pend;
  output chol_ps_pend;
  output chol_ps_want;
  output chol_ps_go;
  output [IDX_W-1:0] chol_ps_row;
  output chol_bs_v;
  output chol_fail_seen;
  output [UST_WIDE_W-1:0] chol_min_run;
  output [UST_WIDE_W-1:0] chol_max_run;

  integer stage;

  // ordered key of a wide value, every zero maps to the same key
  function [UST_WIDE_W-1:0] wide_key;
    input [UST_WIDE_W-1:0] value;
    begin
      if (value[SIGN_BIT-1:EXP_LSB] == {UST_EXP_W{1'b0}}) begin
        wide_key = {1'b1, {(UST_WIDE_W - 1) {1'b0}}};
      end else if (value[SIGN_BIT]) begin
        wide_key = ~value;
      end else begin
        wide_key = {1'b1, value[SIGN_BIT-1:0]};
      end
    end
  endfunction

  // wide value in the row units' scale format, with the same zero and saturation
  function [UST_XWIDE_W-1:0] extend;
    input [UST_WIDE_W-1:0] value;
    reg [UST_EXP_W-1:0] exponent;
    begin
      exponent = value[SIGN_BIT-1:EXP_LSB];
      if (exponent == {UST_EXP_W{1'b0}}) begin
        extend = {UST_XWIDE_W{1'b0}};
      end else if (exponent == EXP_SAT) begin
        extend = {value[SIGN_BIT], {UST_XEXP_W{1'b1}}, {UST_WIDE_FRAC_W{1'b0}}};
      end else begin
        extend = {
          value[SIGN_BIT],
          {2'b00, exponent} + XEXP_SHIFT,
          value[EXP_LSB-1:0]
        };
      end
    end
  endfunction

  // lanes at or below a row index, the Y part of a pivot row
  function [LANES-1:0] lanes_upto;
    input [IDX_W-1:0] last;
    integer n;
    begin
      for (n = 0; n < LANES; n = n + 1) begin
        lanes_upto[n] = (n <= last);
      end
    end
  endfunction

  function [A_W-1:0] keep_lanes;
    input [A_W-1:0] data;
    input [LANES-1:0] keep;
    integer n;
    begin
      for (n = 0; n < LANES; n = n + 1) begin
        keep_lanes[n*UST_CWIDE_W+:UST_CWIDE_W] = keep[n] ? data[n*UST_CWIDE_W+:UST_CWIDE_W] :
            {UST_CWIDE_W{1'b0}};
      end
    end
  endfunction

  // diagonal of B, kept for the pivot test results; an absent layer is kept as
  // saturation so that the running minimum passes over it
  reg [UST_WIDE_W-1:0] chol_bdiags[0:UST_L_MAX-1];
  reg [UST_WIDE_W-1:0] chol_max_run;
  wire chol_new_max = (chol_ld_arrive_row == {IDX_W{1'b0}}) || (wide_key(
      chol_ld_bdiag
  ) > wide_key(
      chol_max_run
  ));

  always @(posedge clk) begin
    if (chol_ld_arrive) begin
      chol_bdiags[chol_ld_arrive_row[ROW_ADDR_W-1:0]] <= (chol_ld_bdiag[SIGN_BIT-1:EXP_LSB] ==
          {UST_EXP_W{1'b0}}) ? UST_WIDE_SAT : chol_ld_bdiag;
      if (chol_new_max) begin
        chol_max_run <= chol_ld_bdiag;
      end
    end
  end

  // The diagonal of the row leaving the pivot unit is read a cycle ahead. Its
  // load write lands far earlier, and the next load waits for a new start.
  // rows fit the address width, the top bit of an index goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] chol_piv_soon_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_piv_soon_valid;
  wire chol_piv_soon_fail;
  wire [UST_XWIDE_W-1:0] chol_piv_diag_q_next;
  wire [UST_XWIDE_W-1:0] chol_piv_clamp_q_next;
  reg [UST_WIDE_W-1:0] chol_piv_bdiag;

  always @(posedge clk) begin
    chol_piv_bdiag <= chol_bdiags[chol_piv_soon_row[ROW_ADDR_W-1:0]];
  end

  wire [ROW_ADDR_W-1:0] chol_out_addr = chol_out_row[ROW_ADDR_W-1:0];

  // starting diagonals B_ii + mu
  reg [UST_WIDE_W-1:0] chol_a0[0:UST_L_MAX-1];

  always @(posedge clk) begin
    if (chol_out_v && chol_out_kind == KIND_LOAD) begin
      chol_a0[chol_out_addr] <= chol_out_diag;
    end
  end

  // Threshold of the next pivot row, 2^-14 of its starting diagonal, formed
  // ahead so that the landing row only meets a compare.
  reg [IDX_W-1:0] chol_land_count;
  reg [UST_WIDE_W-1:0] chol_next_thr;
  wire [UST_WIDE_W-1:0] chol_next_base = chol_a0[chol_land_count[ROW_ADDR_W-1:0]];
  wire [UST_EXP_W-1:0] chol_next_exp = chol_next_base[SIGN_BIT-1:EXP_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_land_count <= {IDX_W{1'b0}};
    end else if (chol_start) begin
      chol_land_count <= {IDX_W{1'b0}};
    end else if (chol_out_land) begin
      chol_land_count <= chol_land_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (chol_next_exp == EXP_SAT) begin
      chol_next_thr <= chol_next_base;
    end else if (chol_next_exp <= REL_SHIFT) begin
      chol_next_thr <= UST_WIDE_ZERO;
    end else begin
      chol_next_thr <= {
        chol_next_base[SIGN_BIT], chol_next_exp - REL_SHIFT, chol_next_base[EXP_LSB-1:0]
      };
    end
  end

  // pivot unit, fed by every landing pivot row
  wire chol_piv_r_fail;
  wire [UST_WIDE_W-1:0] chol_piv_r;
  wire [UST_XWIDE_W-1:0] chol_piv_q;

  ust_chol_pivot u_pivot (
      .clk        (clk),
      .rst_n      (rst_n),
      .piv_start  (chol_out_land),
      .piv_row    (chol_out_row),
      .piv_diag   (chol_land_diag),
      .piv_first  (chol_out_kind == KIND_LOAD),
      .piv_thr    (chol_next_thr),
      .piv_valid  (chol_piv_r_valid),
      .piv_out_row(chol_piv_r_row),
      .piv_soon_row(chol_piv_soon_row),
      .piv_soon_valid(chol_piv_soon_valid),
      .piv_soon_fail(chol_piv_soon_fail),
      .piv_fail   (chol_piv_r_fail),
      .piv_r      (chol_piv_r),
      .piv_q      (chol_piv_q),
      .piv_diag_q_next(chol_piv_diag_q_next),
      .piv_clamp_q_next(chol_piv_clamp_q_next)
  );

  // 1/u_kk of every pivot, kept for back substitution
  reg [UST_WIDE_W-1:0] chol_rinv[0:UST_L_MAX-1];

  always @(posedge clk) begin
    if (chol_piv_r_valid) begin
      chol_rinv[chol_piv_r_row[ROW_ADDR_W-1:0]] <= chol_piv_r;
    end
  end

  // pivot test results
  reg chol_fail_seen;
  reg [UST_WIDE_W-1:0] chol_min_run;
  wire chol_new_min = (chol_piv_r_row == {IDX_W{1'b0}}) || (wide_key(
      chol_piv_bdiag
  ) < wide_key(
      chol_min_run
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_fail_seen <= 1'b0;
    end else if (chol_start) begin
      chol_fail_seen <= 1'b0;
    end else if (chol_piv_r_valid && chol_piv_r_fail) begin
      chol_fail_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (chol_piv_r_valid && !chol_fail_seen) begin
      if (chol_new_min) begin
        chol_min_run <= chol_piv_bdiag;
      end
    end
  end

  // vector registers: pivot rows by step parity forward, z rows by step backward
  reg [A_W-1:0] chol_vec0;
  reg [A_W-1:0] chol_vec1;

  // real scales by parity, q_k forward and r_s backward
  reg [UST_XWIDE_W-1:0] chol_scale0;
  reg [UST_XWIDE_W-1:0] chol_scale1;
  wire [UST_XWIDE_W-1:0] chol_bk_load_r = extend(chol_rinv[chol_bk_load_s[ROW_ADDR_W-1:0]]);

  wire [UST_XWIDE_W-1:0] chol_scale0_next = (chol_piv_r_valid && !chol_piv_r_row[0]) ? chol_piv_q :
      (chol_bk_load_scale && !chol_bk_load_sel) ? chol_bk_load_r : chol_scale0;
  wire [UST_XWIDE_W-1:0] chol_scale1_next = (chol_piv_r_valid && chol_piv_r_row[0]) ? chol_piv_q :
      (chol_bk_load_scale && chol_bk_load_sel) ? chol_bk_load_r : chol_scale1;

  always @(posedge clk) begin
    chol_scale0 <= chol_scale0_next;
    chol_scale1 <= chol_scale1_next;
  end

  // The scale of each parity is given as it will stand in the next cycle, so
  // that the row units register their own copies of the picked scale. An op
  // meeting its q in the cycle the pivot unit gives it takes the value from
  // the evaluator that the pivot test picks, and any other op the q register.
  wire chol_soon0 = chol_piv_soon_valid && !chol_piv_soon_row[0];
  wire chol_soon1 = chol_piv_soon_valid && chol_piv_soon_row[0];
  wire [UST_XWIDE_W-1:0] chol_fresh_q_next = chol_piv_soon_fail ? chol_piv_clamp_q_next :
      chol_piv_diag_q_next;

  assign chol_scale_next = {
    chol_soon1 ? chol_fresh_q_next : chol_scale1_next,
    chol_soon0 ? chol_fresh_q_next : chol_scale0_next
  };

  // row scaler, pivot rows forward and X rows backward
  reg chol_bs_v;
  reg chol_bs_sel;
  reg [IDX_W-1:0] chol_bs_row;
  reg [UST_WIDE_W-1:0] chol_bs_r;
  wire chol_ps_go;
  wire [IDX_W-1:0] chol_ps_row;
  wire [UST_WIDE_W-1:0] chol_ps_r;
  wire chol_sc_in_v = chol_ps_go || chol_bs_v;
  wire chol_sc_in_fwd = chol_ps_go;
  wire [IDX_W-1:0] chol_sc_in_row = chol_ps_go ? chol_ps_row : chol_bs_row;
  wire chol_sc_in_sel = chol_ps_go ? chol_ps_row[0] : chol_bs_sel;
  wire [UST_WIDE_W-1:0] chol_sc_in_r = chol_ps_go ? chol_ps_r : chol_bs_r;

  // The scaler's choice of vector register is registered once a lane before
  // its multipliers, a cycle after the request, so that the request logic
  // does not fan out into them. The vector registers hold their row for far
  // longer than that cycle.
  (* keep *) reg [LANES-1:0] chol_sc_sel_lane;
  reg [UST_WIDE_W-1:0] chol_sc_r_s0;
  wire [A_W-1:0] chol_sc_in_row_data;
  genvar sc_lane;

  always @(posedge clk) begin
    chol_sc_sel_lane <= {LANES{chol_sc_in_sel}};
    chol_sc_r_s0 <= chol_sc_in_r;
  end

  generate
    for (sc_lane = 0; sc_lane < LANES; sc_lane = sc_lane + 1) begin : g_sc_in
      assign chol_sc_in_row_data[sc_lane*UST_CWIDE_W+:UST_CWIDE_W] = chol_sc_sel_lane[sc_lane] ?
          chol_vec1[sc_lane*UST_CWIDE_W+:UST_CWIDE_W] : chol_vec0[sc_lane*UST_CWIDE_W+:UST_CWIDE_W];
    end
  endgenerate
  wire [A_W-1:0] chol_sc_out;

  ust_chol_scale u_scale (
      .clk      (clk),
      .scale_row(chol_sc_in_row_data),
      .scale_r  (chol_sc_r_s0),
      .scale_y  (chol_sc_out)
  );

  reg [SCALE_DEPTH:1] chol_sc_v;
  reg [SCALE_DEPTH:1] chol_sc_fwd;
  reg [IDX_W-1:0] chol_sc_row[1:SCALE_DEPTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_sc_v   <= {SCALE_DEPTH{1'b0}};
      chol_sc_fwd <= {SCALE_DEPTH{1'b0}};
      for (stage = 1; stage <= SCALE_DEPTH; stage = stage + 1) begin
        chol_sc_row[stage] <= {IDX_W{1'b0}};
      end
    end else begin
      chol_sc_v <= {chol_sc_v[SCALE_DEPTH-1:1], chol_sc_in_v};
      chol_sc_fwd <= {chol_sc_fwd[SCALE_DEPTH-1:1], chol_sc_in_fwd};
      chol_sc_row[1] <= chol_sc_in_row;
      for (stage = 2; stage <= SCALE_DEPTH; stage = stage + 1) begin
        chol_sc_row[stage] <= chol_sc_row[stage-1];
      end
    end
  end

  wire [IDX_W-1:0] chol_sc_out_row = chol_sc_row[SCALE_DEPTH];
  wire chol_sc_out_piv = chol_sc_v[SCALE_DEPTH] && chol_sc_fwd[SCALE_DEPTH];
  wire chol_sc_out_x = chol_sc_v[SCALE_DEPTH] && !chol_sc_fwd[SCALE_DEPTH];
  wire chol_fwd_last = chol_sc_out_piv && (chol_sc_out_row + 1'b1 == chol_l);

  // A pivot row is scaled once the scaled row before it has been written.
  // That waits on the write ports, never on the elimination.
  reg chol_ps_pend;
  reg [IDX_W-1:0] chol_ps_row_r;
  reg [UST_WIDE_W-1:0] chol_ps_r_r;
  reg chol_pa_pend;
  reg chol_px_pend;
  wire chol_ps_want = chol_piv_r_valid || chol_ps_pend;

  assign chol_ps_row = chol_piv_r_valid ? chol_piv_r_row : chol_ps_row_r;
  assign chol_ps_r = chol_piv_r_valid ? chol_piv_r : chol_ps_r_r;
  assign chol_ps_go = chol_ps_want && !chol_pa_pend && !chol_px_pend && !chol_norm_y_busy &&
      !chol_bs_v && (chol_sc_v == {SCALE_DEPTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_ps_pend <= 1'b0;
    end else if (chol_start) begin
      chol_ps_pend <= 1'b0;
    end else begin
      chol_ps_pend <= chol_ps_want && !chol_ps_go;
    end
  end

  always @(posedge clk) begin
    if (chol_piv_r_valid) begin
      chol_ps_row_r <= chol_piv_r_row;
      chol_ps_r_r   <= chol_piv_r;
    end
  end

  // scaled pivot row, held until both its writes are done
  reg [  A_W-1:0] chol_pivot_row;
  reg [IDX_W-1:0] chol_pivot_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_pivot_idx <= {IDX_W{1'b0}};
      chol_pa_pend   <= 1'b0;
      chol_px_pend   <= 1'b0;
    end else if (chol_sc_out_piv) begin
      chol_pivot_idx <= chol_sc_out_row;
      chol_pa_pend   <= 1'b1;
      chol_px_pend   <= 1'b1;
    end else begin
      if (chol_pa_wr) begin
        chol_pa_pend <= 1'b0;
      end
      if (chol_px_wr) begin
        chol_px_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (chol_sc_out_piv) begin
      chol_pivot_row <= chol_sc_out;
    end
  end

  // the last lane of a pivot row is never a Y entry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [A_W-1:0] chol_pivot_keep = keep_lanes(chol_pivot_row, lanes_upto(chol_pivot_idx));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [X_W-1:0] chol_pivot_y = chol_pivot_keep[X_W-1:0];

  // vector register writes
  always @(posedge clk) begin
    if (chol_out_land && !chol_out_row[0]) begin
      chol_vec0 <= chol_sum;
    end else if (chol_fwd_last && !chol_sc_out_row[0]) begin
      chol_vec0 <= keep_lanes(chol_sc_out, lanes_upto(chol_sc_out_row));
    end else if (chol_out_next && !chol_out_row[0]) begin
      chol_vec0 <= chol_sum;
    end
    if (chol_out_land && chol_out_row[0]) begin
      chol_vec1 <= chol_sum;
    end else if (chol_fwd_last && chol_sc_out_row[0]) begin
      chol_vec1 <= keep_lanes(chol_sc_out, lanes_upto(chol_sc_out_row));
    end else if (chol_out_next && chol_out_row[0]) begin
      chol_vec1 <= chol_sum;
    end
  end

  // scale request for x_s, the cycle after z_s lands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_bs_v <= 1'b0;
    end else begin
      chol_bs_v <= chol_fwd_last || chol_out_next;
    end
  end

  always @(posedge clk) begin
    if (chol_fwd_last) begin
      chol_bs_sel <= chol_sc_out_row[0];
      chol_bs_row <= chol_sc_out_row;
      chol_bs_r   <= chol_rinv[chol_sc_out_row[ROW_ADDR_W-1:0]];
    end else if (chol_out_next) begin
      chol_bs_sel <= chol_out_row[0];
      chol_bs_row <= chol_out_row;
      chol_bs_r   <= chol_rinv[chol_out_addr];
    end
  end

endmodule
