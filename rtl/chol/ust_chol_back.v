module ust_chol_back (
    clk,
    rst_n,
    chol_start,
    chol_l,
    chol_piv_r_valid,
    chol_piv_r_row,
    chol_a_rd_op,
    chol_a_busy,
    chol_a_rd_data,
    chol_fwd_eff_on,
    chol_x_hard,
    chol_x_wait,
    eng_op_grant,
    chol_next_soon,
    chol_fwd_last,
    chol_sc_out_row,
    chol_sc_out_x,
    chol_sc_out,
    chol_xh_wr,
    chol_pf_issue,
    chol_pf_row,
    chol_pf_mult,
    chol_pf_count,
    chol_pf_pop,
    chol_bk_want,
    chol_bk_issue,
    chol_bk_eff_i,
    chol_bk_eff_s,
    chol_bk_eff_sel,
    chol_bk_fresh,
    chol_bk_next,
    chol_bk_load_scale,
    chol_bk_load_sel,
    chol_bk_load_s,
    chol_x_hold,
    chol_xh_row,
    chol_xh_pend,
    chol_x_made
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
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [IDX_W-1:0] IDX_TWO = 2;

  // op kinds and pipeline depths

  input clk;
  input rst_n;
  input chol_start;
  input [IDX_W-1:0] chol_l;
  input chol_piv_r_valid;
  input [IDX_W-1:0] chol_piv_r_row;
  input chol_a_rd_op;
  input [UST_L_MAX-1:0] chol_a_busy;
  input [A_W-1:0] chol_a_rd_data;
  input chol_fwd_eff_on;
  input [UST_L_MAX-1:0] chol_x_hard;
  input [UST_L_MAX-1:0] chol_x_wait;
  input eng_op_grant;
  input chol_next_soon;
  input chol_fwd_last;
  input [IDX_W-1:0] chol_sc_out_row;
  input chol_sc_out_x;
  input [X_W-1:0] chol_sc_out;
  input chol_xh_wr;
  output chol_pf_issue;
  output [ROW_ADDR_W-1:0] chol_pf_row;
  output [UST_CWIDE_W-1:0] chol_pf_mult;
  output [3:0] chol_pf_count;
  output chol_pf_pop;
  output chol_bk_want;
  output chol_bk_issue;
  output [IDX_W-1:0] chol_bk_eff_i;
  output [IDX_W-1:0] chol_bk_eff_s;
  output chol_bk_eff_sel;
  output chol_bk_fresh;
  output chol_bk_next;
  output chol_bk_load_scale;
  output chol_bk_load_sel;
  output [IDX_W-1:0] chol_bk_load_s;
  output [X_W-1:0] chol_x_hold;
  output [ROW_ADDR_W-1:0] chol_xh_row;
  output chol_xh_pend;
  output [IDX_W-1:0] chol_x_made;

  // back substitution multipliers, fetched ahead of the ops
  wire chol_pf_start = chol_piv_r_valid && (chol_piv_r_row + 1'b1 == chol_l) &&
      (chol_piv_r_row != {IDX_W{1'b0}});

  ust_chol_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_start  (chol_pf_start),
      .fetch_top    (chol_piv_r_row),
      .fetch_blocked(chol_a_rd_op),
      .fetch_busy   (chol_a_busy),
      .fetch_rd_en  (chol_pf_issue),
      .fetch_rd_addr(chol_pf_row),
      .fetch_rd_data(chol_a_rd_data),
      .fetch_pop    (chol_pf_pop),
      .fetch_count  (chol_pf_count),
      .fetch_mult   (chol_pf_mult)
  );

  // back substitution issue, z_s in the vector register of the parity of s
  reg chol_bk_on;
  reg [IDX_W-1:0] chol_bk_s;
  reg [IDX_W-1:0] chol_bk_i;
  reg chol_bk_next;
  wire chol_bk_ready = (chol_pf_count != 4'd0);

  // The next step's first op is granted the cycle before its vector lands once
  // the current step has issued its last target, and takes the vector straight
  // from the unit as it enters.
  wire chol_bk_switch = !chol_bk_on && (chol_bk_next || chol_next_soon);
  assign chol_bk_fresh = chol_bk_switch && chol_next_soon;
  assign chol_bk_eff_s = chol_bk_switch ? chol_bk_s - 1'b1 : chol_bk_s;
  wire [IDX_W-1:0] chol_bk_first_i = chol_bk_s - IDX_TWO;
  assign chol_bk_eff_i = chol_bk_switch ? chol_bk_first_i : chol_bk_i;
  wire chol_bk_eff_on = chol_bk_switch ? (chol_bk_s != IDX_ONE) : chol_bk_on;
  assign chol_bk_eff_sel = chol_bk_eff_s[0];
  // each candidate target looks up its scoreboard bit before the pick
  wire [UST_L_MAX-1:0] chol_x_block = chol_x_hard | chol_x_wait;
  wire chol_bk_cont_ok = chol_bk_on && !chol_x_block[chol_bk_i[ROW_ADDR_W-1:0]];
  wire chol_bk_switch_ok = (chol_bk_s != IDX_ONE) && !chol_x_block[chol_bk_first_i[ROW_ADDR_W-1:0]];
  assign chol_bk_want = (chol_bk_switch ? chol_bk_switch_ok : chol_bk_cont_ok) && chol_bk_ready &&
      !chol_fwd_eff_on;
  assign chol_bk_issue = chol_bk_want && eng_op_grant;

  assign chol_pf_pop = chol_bk_issue;

  // r_s of each back step goes to the scale register of its vector
  assign chol_bk_load_scale = chol_fwd_last || chol_bk_switch;
  assign chol_bk_load_sel = chol_fwd_last ? chol_sc_out_row[0] : chol_bk_eff_sel;
  assign chol_bk_load_s = chol_fwd_last ? chol_sc_out_row : chol_bk_eff_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_bk_on <= 1'b0;
      chol_bk_s <= {IDX_W{1'b0}};
      chol_bk_i <= {IDX_W{1'b0}};
      chol_bk_next <= 1'b0;
    end else if (chol_start) begin
      chol_bk_on   <= 1'b0;
      chol_bk_next <= 1'b0;
    end else if (chol_fwd_last) begin
      chol_bk_on <= (chol_sc_out_row != {IDX_W{1'b0}});
      chol_bk_s <= chol_sc_out_row;
      chol_bk_i <= chol_sc_out_row - 1'b1;
      chol_bk_next <= 1'b0;
    end else begin
      chol_bk_s <= chol_bk_eff_s;
      chol_bk_next <= !chol_bk_switch && (chol_bk_next || chol_next_soon);
      if (chol_bk_issue) begin
        chol_bk_i  <= chol_bk_eff_i - 1'b1;
        chol_bk_on <= (chol_bk_eff_i != {IDX_W{1'b0}});
      end else begin
        chol_bk_i  <= chol_bk_eff_i;
        chol_bk_on <= chol_bk_eff_on;
      end
    end
  end

  // finished X rows
  reg [X_W-1:0] chol_x_hold;
  reg [ROW_ADDR_W-1:0] chol_xh_row;
  reg chol_xh_pend;
  reg [IDX_W-1:0] chol_x_made;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_xh_row  <= {ROW_ADDR_W{1'b0}};
      chol_xh_pend <= 1'b0;
      chol_x_made  <= {IDX_W{1'b0}};
    end else if (chol_start) begin
      chol_x_made <= {IDX_W{1'b0}};
    end else if (chol_sc_out_x) begin
      chol_xh_row  <= chol_sc_out_row[ROW_ADDR_W-1:0];
      chol_xh_pend <= 1'b1;
      chol_x_made  <= chol_x_made + 1'b1;
    end else if (chol_xh_wr) begin
      chol_xh_pend <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (chol_sc_out_x) begin
      chol_x_hold <= chol_sc_out[X_W-1:0];
    end
  end

endmodule
