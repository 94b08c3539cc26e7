module ust_chol_issue (
    clk,
    rst_n,
    chol_start,
    chol_l,
    chol_ld_issue,
    chol_ld_next,
    chol_ld_v_s3,
    chol_ld_row_s3,
    chol_absent,
    eng_op_grant,
    eng_op_unit,
    eng_unit_sum,
    eng_unit_raw,
    chol_a_rd_data,
    chol_x_rd_data,
    chol_pf_issue,
    chol_pf_row,
    chol_pf_mult,
    chol_vec0,
    chol_vec1,
    chol_bk_want,
    chol_bk_issue,
    chol_bk_eff_i,
    chol_bk_eff_s,
    chol_bk_eff_sel,
    chol_bk_fresh,
    chol_bk_next,
    chol_x_hold,
    chol_xh_row,
    chol_xh_pend,
    chol_sc_out_piv,
    chol_sc_out_x,
    chol_sc_out_row,
    chol_pa_pend,
    chol_px_pend,
    chol_pivot_idx,
    chol_pivot_row,
    chol_pivot_y,
    eng_op_req,
    eng_op_urgent,
    eng_op_first,
    eng_op_conj,
    eng_op_vec,
    eng_op_mult,
    eng_op_cross,
    eng_op_keep,
    eng_op_par,
    eng_sum_old,
    chol_a_rd_en,
    chol_a_rd_addr,
    chol_a_rd_op,
    chol_x_rd_en,
    chol_x_rd_addr,
    chol_x_rd_op,
    chol_a_wr_en,
    chol_a_wr_addr,
    chol_a_wr_data,
    chol_x_wr_en,
    chol_x_wr_addr,
    chol_x_wr_data,
    chol_sum,
    chol_sum_in_op,
    chol_out_v,
    chol_out_kind,
    chol_out_row,
    chol_out_land,
    chol_out_next,
    chol_out_diag,
    chol_land_diag,
    eng_ld_diag,
    chol_pa_wr,
    chol_px_wr,
    chol_xh_wr,
    chol_a_busy,
    chol_x_busy,
    chol_x_hard,
    chol_x_wait,
    chol_fwd_eff_on,
    chol_fwd_pend,
    chol_fwd_issue,
    chol_fwd_eff_k,
    chol_fwd_eff_i,
    chol_land_soon,
    chol_next_soon,
    chol_enter_fwd,
    chol_enter_k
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

  // op kinds and pipeline depths
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd0;
  localparam [KIND_W-1:0] KIND_FWD = 2'd1;
  localparam [KIND_W-1:0] KIND_BACK = 2'd2;
  localparam OP_DEPTH = UST_CMUL_LAT;
  localparam OP_READ = UST_CMUL_LAT - 1;
  localparam SUM_DEPTH = UST_FMS_LAT;
  localparam UNITS = (UST_L_MAX > 8) ? 2 : 1;
  localparam UNIT_W = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;

  input clk;
  input rst_n;
  input chol_start;
  input [IDX_W-1:0] chol_l;
  input chol_ld_issue;
  input [IDX_W-1:0] chol_ld_next;
  input chol_ld_v_s3;
  input [IDX_W-1:0] chol_ld_row_s3;
  input [UST_L_MAX-1:0] chol_absent;
  input eng_op_grant;
  input [UNIT_W-1:0] eng_op_unit;
  input [UNITS*A_W-1:0] eng_unit_sum;
  input [A_W-1:0] eng_unit_raw;
  input [A_W-1:0] chol_a_rd_data;
  input [X_W-1:0] chol_x_rd_data;
  input chol_pf_issue;
  input [ROW_ADDR_W-1:0] chol_pf_row;
  input [UST_CWIDE_W-1:0] chol_pf_mult;
  input [A_W-1:0] chol_vec0;
  input [A_W-1:0] chol_vec1;
  input chol_bk_want;
  input chol_bk_issue;
  input [IDX_W-1:0] chol_bk_eff_i;
  input [IDX_W-1:0] chol_bk_eff_s;
  input chol_bk_eff_sel;
  input chol_bk_fresh;
  input chol_bk_next;
  input [X_W-1:0] chol_x_hold;
  input [ROW_ADDR_W-1:0] chol_xh_row;
  input chol_xh_pend;
  input chol_sc_out_piv;
  input chol_sc_out_x;
  input [IDX_W-1:0] chol_sc_out_row;
  input chol_pa_pend;
  input chol_px_pend;
  input [IDX_W-1:0] chol_pivot_idx;
  input [A_W-1:0] chol_pivot_row;
  input [X_W-1:0] chol_pivot_y;
  output eng_op_req;
  output eng_op_urgent;
  output eng_op_first;
  output eng_op_conj;
  output [A_W-1:0] eng_op_vec;
  output [UST_CWIDE_W-1:0] eng_op_mult;
  output [UST_CWIDE_W-1:0] eng_op_cross;
  output [LANES-1:0] eng_op_keep;
  output eng_op_par;
  output [A_W-1:0] eng_sum_old;
  output chol_a_rd_en;
  output [ROW_ADDR_W-1:0] chol_a_rd_addr;
  output chol_a_rd_op;
  output chol_x_rd_en;
  output [ROW_ADDR_W-1:0] chol_x_rd_addr;
  output chol_x_rd_op;
  output chol_a_wr_en;
  output [ROW_ADDR_W-1:0] chol_a_wr_addr;
  output [A_W-1:0] chol_a_wr_data;
  output chol_x_wr_en;
  output [ROW_ADDR_W-1:0] chol_x_wr_addr;
  output [X_W-1:0] chol_x_wr_data;
  output [A_W-1:0] chol_sum;
  output chol_sum_in_op;
  output chol_out_v;
  output [KIND_W-1:0] chol_out_kind;
  output [IDX_W-1:0] chol_out_row;
  output chol_out_land;
  output chol_out_next;
  output [UST_WIDE_W-1:0] chol_out_diag;
  output [UST_WIDE_W-1:0] chol_land_diag;
  input [UST_WIDE_W-1:0] eng_ld_diag;
  output chol_pa_wr;
  output chol_px_wr;
  output chol_xh_wr;
  output [UST_L_MAX-1:0] chol_a_busy;
  output [UST_L_MAX-1:0] chol_x_busy;
  output [UST_L_MAX-1:0] chol_x_hard;
  output [UST_L_MAX-1:0] chol_x_wait;
  output chol_fwd_eff_on;
  output chol_fwd_pend;
  output chol_fwd_issue;
  output [IDX_W-1:0] chol_fwd_eff_k;
  output [IDX_W-1:0] chol_fwd_eff_i;
  output chol_land_soon;
  output chol_next_soon;
  output chol_enter_fwd;
  output [IDX_W-1:0] chol_enter_k;

  integer stage;

  // one byte of a lane of a packed row, zero past its end
  function [7:0] lane_byte_of;
    input [A_W-1:0] data;
    input [LANES-1:0] hot;
    input integer byte_index;
    integer n;
    begin
      lane_byte_of = 8'd0;
      for (n = 0; n < LANES; n = n + 1) begin
        lane_byte_of = lane_byte_of | ({8{hot[n]}} & data[n*UST_CWIDE_W+byte_index*8+:8]);
      end
    end
  endfunction

  // one-hot lane of an index, none past the row
  function [LANES-1:0] lane_hot;
    input [IDX_W-1:0] index;
    integer n;
    begin
      for (n = 0; n < LANES; n = n + 1) begin
        lane_hot[n] = (index == n[IDX_W-1:0]);
      end
    end
  endfunction

  function [UST_CWIDE_W-1:0] lane_pick;
    input [A_W-1:0] data;
    input [LANES-1:0] hot;
    integer n;
    begin
      lane_pick = {UST_CWIDE_W{1'b0}};
      for (n = 0; n < LANES; n = n + 1) begin
        lane_pick = lane_pick | ({UST_CWIDE_W{hot[n]}} & data[n*UST_CWIDE_W+:UST_CWIDE_W]);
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

  wire [UST_L_MAX-1:0] chol_a_hard;
  wire [UST_L_MAX-1:0] chol_a_wait;

  // An op granted in one cycle enters its unit in the next, with the fields
  // latched here. Its vector and multiplier are taken as it enters, from the
  // unit output when its row lands in that cycle.
  wire chol_op_issue;
  wire [KIND_W-1:0] chol_op_kind;
  wire [IDX_W-1:0] chol_op_row;
  wire chol_op_first;
  wire chol_op_fresh;
  wire chol_op_vsel;
  wire [IDX_W-1:0] chol_op_lane;
  wire [LANES-1:0] chol_op_keep;
  wire chol_op_par;
  reg chol_en_v;
  reg [KIND_W-1:0] chol_en_kind;
  reg [IDX_W-1:0] chol_en_row;
  reg chol_en_first;
  reg [UNIT_W-1:0] chol_en_unit;
  reg [IDX_W-1:0] chol_en_k;
  reg [LANES-1:0] chol_en_keep;
  reg chol_en_par;
  reg chol_en_absent;
  reg [UST_CWIDE_W-1:0] chol_en_bmult;

  // The fields are taken every cycle, whether or not the op is granted, so the
  // late grant drives only the valid bit. Every use of a field is qualified by
  // that bit or by the valid bits behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_en_v <= 1'b0;
      chol_en_kind <= KIND_LOAD;
    end else begin
      chol_en_v <= chol_op_issue;
      chol_en_kind <= chol_op_kind;
    end
  end

  always @(posedge clk) begin
    chol_en_row   <= chol_op_row;
    chol_en_first <= chol_op_first;
    chol_en_unit  <= eng_op_unit;
    chol_en_k     <= chol_fwd_eff_k;
    chol_en_keep  <= chol_op_keep;
    chol_en_par   <= chol_op_par;
  end

  always @(posedge clk) begin
    chol_en_absent <= (chol_op_kind == KIND_FWD) && chol_absent[chol_op_row[ROW_ADDR_W-1:0]];
  end

  // The queue head only moves on an issue, so the back multiplier is taken while the op is
  // requested rather than on its late grant.
  always @(posedge clk) begin
    if (chol_bk_want) begin
      chol_en_bmult <= chol_pf_mult;
    end
  end

  // A fresh row never comes from a load, which holds back its probes' ops, so
  // it is taken before the load's diagonal adder, off this path. First ops
  // run on unit 0 only, so a fresh row needs no unit select either.
  // The vector select is kept once a quarter lane, so that no one register drives it all.
  localparam QUARTER_W = UST_WIDE_W / 2;
  wire [  A_W-1:0] chol_sum_raw;
  wire [  A_W-1:0] chol_en_vec;
  (* keep *)reg  [4*LANES-1:0] chol_en_fresh_lane;
  (* keep *)reg  [4*LANES-1:0] chol_en_vsel_lane;
  genvar vlane;
  genvar vquarter;

  always @(posedge clk) begin
    chol_en_fresh_lane <= {(4 * LANES) {chol_op_fresh}};
    chol_en_vsel_lane  <= {(4 * LANES) {chol_op_vsel}};
  end

  generate
    for (vlane = 0; vlane < LANES; vlane = vlane + 1) begin : g_en_vec
      for (vquarter = 0; vquarter < 4; vquarter = vquarter + 1) begin : g_quarter
        localparam BASE = vlane * UST_CWIDE_W + vquarter * QUARTER_W;
        assign chol_en_vec[BASE+:QUARTER_W] = chol_en_fresh_lane[4*vlane+vquarter] ?
            chol_sum_raw[BASE+:QUARTER_W] : (chol_en_vsel_lane[4*vlane+vquarter] ?
            chol_vec1[BASE+:QUARTER_W] : chol_vec0[BASE+:QUARTER_W]);
      end
    end
  endgenerate
  wire chol_en_back = (chol_en_kind == KIND_BACK);
  // The multiplier's source and lane are kept once a byte, for the same
  // reason. A copy a bit would load the request logic with the whole multiplier.
  // Its lane is picked from the landing row and from both vector registers
  // side by side, so the multiplier does not wait on the vector select. A
  // second copy, with source registers of its own, feeds the row units' cross
  // products.
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_back_byte;
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_fresh_byte;
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_vsel_byte;
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_back_cross;
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_fresh_cross;
  (* keep *) reg [UST_CWIDE_W/8-1:0] chol_en_vsel_cross;
  (* keep *) reg [LANES-1:0] chol_en_lane_byte[0:UST_CWIDE_W/8-1];
  genvar mult_byte;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_en_back_byte  <= {(UST_CWIDE_W / 8) {1'b0}};
      chol_en_back_cross <= {(UST_CWIDE_W / 8) {1'b0}};
    end else begin
      chol_en_back_byte  <= {(UST_CWIDE_W / 8) {chol_op_kind == KIND_BACK}};
      chol_en_back_cross <= {(UST_CWIDE_W / 8) {chol_op_kind == KIND_BACK}};
    end
  end

  always @(posedge clk) begin
    chol_en_fresh_byte  <= {(UST_CWIDE_W / 8) {chol_op_fresh}};
    chol_en_vsel_byte   <= {(UST_CWIDE_W / 8) {chol_op_vsel}};
    chol_en_fresh_cross <= {(UST_CWIDE_W / 8) {chol_op_fresh}};
    chol_en_vsel_cross  <= {(UST_CWIDE_W / 8) {chol_op_vsel}};
  end

  generate
    for (mult_byte = 0; mult_byte < UST_CWIDE_W / 8; mult_byte = mult_byte + 1) begin : g_mult
      wire [7:0] chol_en_raw_byte = lane_byte_of(
          chol_sum_raw, chol_en_lane_byte[mult_byte], mult_byte
      );
      wire [7:0] chol_en_vec0_byte = lane_byte_of(
          chol_vec0, chol_en_lane_byte[mult_byte], mult_byte
      );
      wire [7:0] chol_en_vec1_byte = lane_byte_of(
          chol_vec1, chol_en_lane_byte[mult_byte], mult_byte
      );

      always @(posedge clk) begin
        chol_en_lane_byte[mult_byte] <= lane_hot(chol_op_lane);
      end

      assign eng_op_mult[mult_byte*8+:8] = chol_en_back_byte[mult_byte] ?
          chol_en_bmult[mult_byte*8+:8] : chol_en_fresh_byte[mult_byte] ? chol_en_raw_byte :
          chol_en_vsel_byte[mult_byte] ? chol_en_vec1_byte : chol_en_vec0_byte;
      assign eng_op_cross[mult_byte*8+:8] = chol_en_back_cross[mult_byte] ?
          chol_en_bmult[mult_byte*8+:8] : chol_en_fresh_cross[mult_byte] ? chol_en_raw_byte :
          chol_en_vsel_cross[mult_byte] ? chol_en_vec1_byte : chol_en_vec0_byte;
    end
  endgenerate

  assign eng_op_conj = !chol_en_back;
  assign eng_op_vec  = chol_en_vec;
  // an absent row takes no forward update and stays the identity row
  assign eng_op_keep = chol_en_absent ? {LANES{1'b0}} : chol_en_keep;
  assign eng_op_par = chol_en_par;
  assign chol_enter_fwd = chol_en_v && !chol_en_back;
  assign chol_enter_k = chol_en_k;

  // op tags through the row unit, stage n valid n cycles after the op enters
  reg [OP_DEPTH:1] chol_cm_v;
  reg [UNIT_W-1:0] chol_cm_unit[1:OP_DEPTH];
  reg [KIND_W-1:0] chol_cm_kind[1:OP_DEPTH];
  reg [IDX_W-1:0] chol_cm_row[1:OP_DEPTH];
  reg [OP_DEPTH:1] chol_cm_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_cm_v <= {OP_DEPTH{1'b0}};
      chol_cm_first <= {OP_DEPTH{1'b0}};
      for (stage = 1; stage <= OP_DEPTH; stage = stage + 1) begin
        chol_cm_unit[stage] <= {UNIT_W{1'b0}};
        chol_cm_kind[stage] <= KIND_LOAD;
        chol_cm_row[stage]  <= {IDX_W{1'b0}};
      end
    end else begin
      chol_cm_v <= {chol_cm_v[OP_DEPTH-1:1], chol_en_v};
      chol_cm_first <= {chol_cm_first[OP_DEPTH-1:1], chol_en_first};
      chol_cm_unit[1] <= chol_en_unit;
      chol_cm_kind[1] <= chol_en_kind;
      chol_cm_row[1] <= chol_en_row;
      for (stage = 2; stage <= OP_DEPTH; stage = stage + 1) begin
        chol_cm_unit[stage] <= chol_cm_unit[stage-1];
        chol_cm_kind[stage] <= chol_cm_kind[stage-1];
        chol_cm_row[stage]  <= chol_cm_row[stage-1];
      end
    end
  end

  // target reads land with the product
  assign chol_a_rd_op   = chol_cm_v[OP_READ] && (chol_cm_kind[OP_READ] == KIND_FWD);
  assign chol_x_rd_op   = chol_cm_v[OP_READ] && (chol_cm_kind[OP_READ] == KIND_BACK);
  assign chol_a_rd_en   = chol_a_rd_op || chol_pf_issue;
  assign chol_a_rd_addr = chol_a_rd_op ? chol_cm_row[OP_READ][ROW_ADDR_W-1:0] : chol_pf_row;
  assign chol_x_rd_en   = chol_x_rd_op;
  assign chol_x_rd_addr = chol_cm_row[OP_READ][ROW_ADDR_W-1:0];

  // fused multiply-subtract stages, loads joining at its input
  assign chol_sum_in_op = chol_cm_v[OP_DEPTH];
  wire chol_sum_in_v = chol_sum_in_op || chol_ld_v_s3;
  wire [KIND_W-1:0] chol_sum_in_kind = chol_sum_in_op ? chol_cm_kind[OP_DEPTH] : KIND_LOAD;
  wire [IDX_W-1:0] chol_sum_in_row = chol_sum_in_op ? chol_cm_row[OP_DEPTH] : chol_ld_row_s3;
  wire chol_sum_in_first = chol_sum_in_op ? chol_cm_first[OP_DEPTH] :
      (chol_ld_row_s3 == {IDX_W{1'b0}});
  wire [A_W-1:0] chol_sum_old = (chol_cm_kind[OP_DEPTH] == KIND_BACK) ?
      {{UST_CWIDE_W{1'b0}}, chol_x_rd_data} : chol_a_rd_data;
  wire [UNIT_W-1:0] chol_sum_in_unit = chol_sum_in_op ? chol_cm_unit[OP_DEPTH] : {UNIT_W{1'b0}};

  assign eng_sum_old = chol_sum_old;

  reg [SUM_DEPTH:1] chol_sm_v;
  reg [UNIT_W-1:0] chol_sm_unit[1:SUM_DEPTH];
  reg [KIND_W-1:0] chol_sm_kind[1:SUM_DEPTH];
  reg [IDX_W-1:0] chol_sm_row[1:SUM_DEPTH];
  reg [SUM_DEPTH:1] chol_sm_first;
  // The diagonal lane of the landing row is decoded a stage ahead, so that the
  // pivot test meets the unit output behind an AND-OR select alone.
  // The pick of a load's diagonal is kept once a bit for the same reason.
  reg [LANES-1:0] chol_out_diag_hot;
  (* keep *) reg [UST_WIDE_W-1:0] chol_out_load_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_out_diag_hot <= lane_hot(IDX_ONE);
      chol_out_load_bit <= {UST_WIDE_W{1'b1}};
    end else begin
      chol_out_diag_hot <= lane_hot(chol_sm_row[SUM_DEPTH-1] + 1'b1);
      chol_out_load_bit <= {UST_WIDE_W{chol_sm_kind[SUM_DEPTH-1] == KIND_LOAD}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_sm_v <= {SUM_DEPTH{1'b0}};
      chol_sm_first <= {SUM_DEPTH{1'b0}};
      for (stage = 1; stage <= SUM_DEPTH; stage = stage + 1) begin
        chol_sm_unit[stage] <= {UNIT_W{1'b0}};
        chol_sm_kind[stage] <= KIND_LOAD;
        chol_sm_row[stage]  <= {IDX_W{1'b0}};
      end
    end else begin
      chol_sm_v <= {chol_sm_v[SUM_DEPTH-1:1], chol_sum_in_v};
      chol_sm_first <= {chol_sm_first[SUM_DEPTH-1:1], chol_sum_in_first};
      chol_sm_unit[1] <= chol_sum_in_unit;
      chol_sm_kind[1] <= chol_sum_in_kind;
      chol_sm_row[1] <= chol_sum_in_row;
      for (stage = 2; stage <= SUM_DEPTH; stage = stage + 1) begin
        chol_sm_unit[stage] <= chol_sm_unit[stage-1];
        chol_sm_kind[stage] <= chol_sm_kind[stage-1];
        chol_sm_row[stage]  <= chol_sm_row[stage-1];
      end
    end
  end

  // sum of the unit that carried the op, loads on unit 0
  // the small build has one unit and never reads the tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UNIT_W-1:0] chol_out_unit = chol_sm_unit[SUM_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (UNITS > 1) begin : g_sum_pick
      assign chol_sum = chol_out_unit[0] ? eng_unit_sum[2*A_W-1:A_W] : eng_unit_sum[A_W-1:0];
      assign chol_sum_raw = eng_unit_raw;
    end else begin : g_sum_one
      assign chol_sum = eng_unit_sum[A_W-1:0];
      assign chol_sum_raw = eng_unit_raw;
    end
  endgenerate

  // results of the update
  assign chol_out_v = chol_sm_v[SUM_DEPTH];
  assign chol_out_kind = chol_sm_kind[SUM_DEPTH];
  assign chol_out_row = chol_sm_row[SUM_DEPTH];
  wire [ROW_ADDR_W-1:0] chol_out_addr = chol_out_row[ROW_ADDR_W-1:0];
  wire chol_out_first = chol_sm_first[SUM_DEPTH];
  assign chol_out_land = chol_out_v && chol_out_first && (chol_out_kind != KIND_BACK);
  assign chol_out_next = chol_out_v && chol_out_first && (chol_out_kind == KIND_BACK);
  wire chol_out_a_wr = chol_out_v && !chol_out_first && (chol_out_kind != KIND_BACK);
  wire chol_out_x_wr = chol_out_v && !chol_out_first && (chol_out_kind == KIND_BACK);
  // landings one cycle ahead, for grants that meet them
  assign chol_land_soon = chol_sm_v[SUM_DEPTH-1] && chol_sm_first[SUM_DEPTH-1] &&
      (chol_sm_kind[SUM_DEPTH-1] != KIND_BACK);
  assign chol_next_soon = chol_sm_v[SUM_DEPTH-1] && chol_sm_first[SUM_DEPTH-1] &&
      (chol_sm_kind[SUM_DEPTH-1] == KIND_BACK);
  wire [IDX_W-1:0] chol_soon_row = chol_sm_row[SUM_DEPTH-1];

  // a diagonal is real, its imaginary part goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_CWIDE_W-1:0] chol_out_diag_c = lane_pick(chol_sum, chol_out_diag_hot);
  /* verilator lint_on UNUSEDSIGNAL */
  assign chol_out_diag = chol_out_diag_c[UST_WIDE_W-1:0];

  // the pivot takes a load's diagonal from its adder and a first op's from unit 0 directly
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_CWIDE_W-1:0] chol_raw_diag_c = lane_pick(chol_sum_raw, chol_out_diag_hot);
  /* verilator lint_on UNUSEDSIGNAL */
  assign chol_land_diag = (chol_out_load_bit & eng_ld_diag) |
      (~chol_out_load_bit & chol_raw_diag_c[UST_WIDE_W-1:0]);

  // Forward elimination issue. Step k starts once its pivot row has landed and
  // every op of step k-1 has been granted. Its first op may be granted in the
  // landing cycle, taking the row from the unit output.
  reg chol_fwd_on;
  reg [IDX_W-1:0] chol_fwd_k;
  reg [IDX_W-1:0] chol_fwd_i;
  reg chol_fwd_wait;
  reg [IDX_W-1:0] chol_fwd_wait_k;
  // Targets of a new step are formed a cycle ahead, out of the request path.
  reg [IDX_W-1:0] chol_soon_target;
  reg [IDX_W-1:0] chol_fwd_wait_i;
  wire chol_fwd_new = !chol_fwd_on && (chol_land_soon || chol_fwd_wait);
  wire [IDX_W-1:0] chol_fwd_new_k = chol_fwd_wait ? chol_fwd_wait_k : chol_soon_row;
  wire [IDX_W-1:0] chol_fwd_new_i = chol_fwd_wait ? chol_fwd_wait_i : chol_soon_target;
  wire chol_fwd_fresh = chol_fwd_new && !chol_fwd_wait;
  assign chol_fwd_eff_on = chol_fwd_new ? (chol_fwd_new_i != chol_l) : chol_fwd_on;
  assign chol_fwd_eff_k  = chol_fwd_new ? chol_fwd_new_k : chol_fwd_k;
  assign chol_fwd_eff_i  = chol_fwd_new ? chol_fwd_new_i : chol_fwd_i;
  // each candidate target looks up its scoreboard bit before the pick
  wire [UST_L_MAX-1:0] chol_a_block = chol_a_hard | chol_a_wait;
  wire chol_fwd_cont_ok = chol_fwd_on && !chol_a_block[chol_fwd_i[ROW_ADDR_W-1:0]];
  wire chol_fwd_wait_ok = (chol_fwd_wait_i != chol_l) &&
      !chol_a_block[chol_fwd_wait_i[ROW_ADDR_W-1:0]];
  wire chol_fwd_soon_ok = (chol_soon_target != chol_l) &&
      !chol_a_block[chol_soon_target[ROW_ADDR_W-1:0]];
  wire chol_fwd_want = chol_fwd_new ? (chol_fwd_wait ? chol_fwd_wait_ok : chol_fwd_soon_ok) :
      chol_fwd_cont_ok;
  assign chol_fwd_issue = chol_fwd_want && eng_op_grant;
  wire chol_fwd_first = chol_fwd_new || (chol_fwd_i == chol_fwd_k + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_soon_target <= IDX_ONE;
    end else begin
      chol_soon_target <= chol_sm_row[SUM_DEPTH-2] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_fwd_on <= 1'b0;
      chol_fwd_k <= {IDX_W{1'b0}};
      chol_fwd_i <= {IDX_W{1'b0}};
      chol_fwd_wait <= 1'b0;
      chol_fwd_wait_k <= {IDX_W{1'b0}};
      chol_fwd_wait_i <= IDX_ONE;
    end else if (chol_start) begin
      chol_fwd_on   <= 1'b0;
      chol_fwd_wait <= 1'b0;
    end else begin
      if (chol_fwd_new) begin
        chol_fwd_wait <= 1'b0;
      end else if (chol_land_soon) begin
        chol_fwd_wait   <= 1'b1;
        chol_fwd_wait_k <= chol_soon_row;
        chol_fwd_wait_i <= chol_soon_target;
      end
      chol_fwd_k <= chol_fwd_eff_k;
      if (chol_fwd_issue) begin
        chol_fwd_i  <= chol_fwd_eff_i + 1'b1;
        chol_fwd_on <= (chol_fwd_eff_i + 1'b1 != chol_l);
      end else begin
        chol_fwd_i  <= chol_fwd_eff_i;
        chol_fwd_on <= chol_fwd_eff_on;
      end
    end
  end

  // target i of pivot k changes Y lanes 0..k and A lanes i+1..L
  wire [LANES-1:0] chol_fwd_keep = lanes_upto(
      chol_fwd_eff_k
  ) | (lanes_upto(
      chol_l
  ) & ~lanes_upto(
      chol_fwd_eff_i
  ));
  wire [IDX_W-1:0] chol_fwd_mult_lane = chol_fwd_eff_i + 1'b1;

  assign chol_fwd_pend = chol_fwd_wait;

  // op select

  assign chol_op_issue = chol_fwd_issue || chol_bk_issue;
  assign chol_op_kind = chol_fwd_want ? KIND_FWD : KIND_BACK;
  assign chol_op_row = chol_fwd_want ? chol_fwd_eff_i : chol_bk_eff_i;
  assign chol_op_first = chol_fwd_want ? chol_fwd_first : (chol_bk_eff_i + 1'b1 == chol_bk_eff_s);

  assign eng_op_req = chol_fwd_want || chol_bk_want;
  assign eng_op_first = chol_op_first;
  // urgent: a first target, or a landed row waiting on this step's last grant
  assign eng_op_urgent = chol_op_first || chol_fwd_wait || chol_bk_next;
  assign chol_op_fresh = chol_fwd_want ? chol_fwd_fresh : chol_bk_fresh;
  assign chol_op_vsel = chol_fwd_want ? chol_fwd_eff_k[0] : chol_bk_eff_sel;
  assign chol_op_lane = chol_fwd_mult_lane;
  assign chol_op_keep = chol_fwd_want ? chol_fwd_keep : lanes_upto(chol_l - 1'b1);
  assign chol_op_par = chol_fwd_want ? chol_fwd_eff_k[0] : chol_bk_eff_sel;

  // write ports, updates first
  assign chol_a_wr_en = chol_out_a_wr || chol_pa_pend;
  assign chol_a_wr_addr = chol_out_a_wr ? chol_out_addr : chol_pivot_idx[ROW_ADDR_W-1:0];
  assign chol_a_wr_data = chol_out_a_wr ? chol_sum : chol_pivot_row;
  assign chol_x_wr_en = chol_out_x_wr || chol_px_pend || chol_xh_pend;
  assign chol_x_wr_addr = chol_out_x_wr ? chol_out_addr :
      (chol_px_pend ? chol_pivot_idx[ROW_ADDR_W-1:0] : chol_xh_row);
  assign chol_x_wr_data = chol_out_x_wr ? chol_sum[X_W-1:0] :
      (chol_px_pend ? chol_pivot_y : chol_x_hold);

  assign chol_pa_wr = chol_pa_pend && !chol_out_a_wr;
  assign chol_px_wr = chol_px_pend && !chol_out_x_wr;
  assign chol_xh_wr = chol_xh_pend && !chol_out_x_wr && !chol_px_pend;

  // scoreboard events
  ust_chol_board u_board_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .board_rmw       (chol_fwd_issue && !chol_op_first),
      .board_rmw_row   (chol_fwd_eff_i),
      .board_land      (chol_out_a_wr && chol_out_kind == KIND_FWD),
      .board_land_row  (chol_out_row),
      .board_hold_a    (chol_ld_issue),
      .board_hold_a_row(chol_ld_next),
      .board_hold_b    (chol_fwd_issue && chol_op_first),
      .board_hold_b_row(chol_fwd_eff_i),
      .board_free_a    (chol_out_a_wr && chol_out_kind == KIND_LOAD),
      .board_free_a_row(chol_out_row),
      .board_free_b    (chol_pa_wr),
      .board_free_b_row(chol_pivot_idx),
      .board_busy      (chol_a_busy),
      .board_hard      (chol_a_hard),
      .board_wait      (chol_a_wait)
  );

  ust_chol_board u_board_x (
      .clk             (clk),
      .rst_n           (rst_n),
      .board_rmw       (chol_bk_issue && !chol_op_first),
      .board_rmw_row   (chol_bk_eff_i),
      .board_land      (chol_out_x_wr),
      .board_land_row  (chol_out_row),
      .board_hold_a    (chol_bk_issue && chol_op_first),
      .board_hold_a_row(chol_bk_eff_i),
      .board_hold_b    (chol_sc_out_piv || chol_sc_out_x),
      .board_hold_b_row(chol_sc_out_row),
      .board_free_a    (chol_px_wr),
      .board_free_a_row(chol_pivot_idx),
      .board_free_b    (chol_xh_wr),
      .board_free_b_row({{(IDX_W - ROW_ADDR_W) {1'b0}}, chol_xh_row}),
      .board_busy      (chol_x_busy),
      .board_hard      (chol_x_hard),
      .board_wait      (chol_x_wait)
  );

endmodule
