module ust_chol_load (
    clk,
    rst_n,
    load_start,
    load_owner_in,
    load_rows,
    load_pack_rows,
    load_busy,
    load_slot_free,
    load_active,
    ctl_layer_user,
    ctl_user_layer0,
    chol_mem_req,
    chol_mem_region,
    chol_mem_buf,
    chol_mem_col,
    chol_mem_major,
    chol_mem_minor,
    mem_chol_mem_rdata,
    chol_d_req,
    chol_d_row,
    user_d_data,
    load_issue,
    load_next,
    load_owner,
    load_arrive,
    load_arrive_row,
    load_arrive_owner,
    load_bdiag,
    load_valid,
    load_valid_owner,
    load_row,
    load_packed,
    load_absent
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
  localparam D_W = 2 * UST_CWIDE_W;
  // owners, one bit per probe engine
  localparam OWNER_W = 3;

  input clk;
  input rst_n;
  input load_start;
  input [OWNER_W-1:0] load_owner_in;
  input [IDX_W-1:0] load_rows;
  input [IDX_W-1:0] load_pack_rows;
  input [UST_L_MAX-1:0] load_busy;
  input load_slot_free;
  output load_active;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  // a first layer is below 16, so its top bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  /* verilator lint_on UNUSEDSIGNAL */
  output chol_mem_req;
  output [2:0] chol_mem_region;
  output chol_mem_buf;
  output chol_mem_col;
  output [UST_IDX_W-1:0] chol_mem_major;
  output [UST_IDX_W-1:0] chol_mem_minor;
  input [UST_CWIDE_W*UST_LANES-1:0] mem_chol_mem_rdata;
  output chol_d_req;
  output [UST_LAYER_W-1:0] chol_d_row;
  input [D_W-1:0] user_d_data;
  output load_issue;
  output [IDX_W-1:0] load_next;
  output [OWNER_W-1:0] load_owner;
  output load_arrive;
  output [IDX_W-1:0] load_arrive_row;
  output [OWNER_W-1:0] load_arrive_owner;
  output [UST_WIDE_W-1:0] load_bdiag;
  output load_valid;
  output [OWNER_W-1:0] load_valid_owner;
  output [IDX_W-1:0] load_row;
  output [A_W-1:0] load_packed;
  output load_absent;

  genvar lane;

  // requests, one row of B and D a cycle
  reg load_on;
  reg [IDX_W-1:0] load_next;
  reg [IDX_W-1:0] load_count;
  reg [OWNER_W-1:0] load_owner;
  wire [ROW_ADDR_W-1:0] load_addr = load_next[ROW_ADDR_W-1:0];
  wire [UST_USER_W-1:0] load_user = ctl_layer_user[load_addr*UST_USER_W+:UST_USER_W];

  reg [IDX_W-1:0] load_layer0;
  integer user;

  // first layer of the row's user, a user past K_max reads as zero
  always @(*) begin
    load_layer0 = {IDX_W{1'b0}};
    for (user = 0; user < UST_K_MAX; user = user + 1) begin
      if (load_user == user[UST_USER_W-1:0]) begin
        load_layer0 = ctl_user_layer0[user*UST_DIM_W+:IDX_W];
      end
    end
  end

  assign load_issue  = load_on && load_slot_free && !load_busy[load_addr];
  assign load_active = load_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_on <= 1'b0;
      load_next <= {IDX_W{1'b0}};
      load_count <= {IDX_W{1'b0}};
      load_owner <= {OWNER_W{1'b0}};
    end else if (load_start) begin
      load_on <= 1'b1;
      load_next <= {IDX_W{1'b0}};
      load_count <= load_rows;
      load_owner <= load_owner_in;
    end else if (load_issue) begin
      load_next <= load_next + 1'b1;
      if (load_next + 1'b1 == load_count) begin
        load_on <= 1'b0;
      end
    end
  end

  assign chol_mem_req = load_issue;
  assign chol_mem_region = UST_RGN_GRAM;
  assign chol_mem_buf = 1'b0;
  assign chol_mem_col = 1'b0;
  assign chol_mem_major = {{(UST_IDX_W - IDX_W) {1'b0}}, load_next};
  assign chol_mem_minor = {UST_IDX_W{1'b0}};
  assign chol_d_req = load_issue;
  assign chol_d_row = load_next[UST_LAYER_W-1:0];

  // data two cycles after the request
  reg load_v_q1;
  reg load_v_q2;
  reg [IDX_W-1:0] load_row_q1;
  reg [IDX_W-1:0] load_row_q2;
  reg [IDX_W-1:0] load_first_q1;
  reg [IDX_W-1:0] load_first_q2;
  reg [OWNER_W-1:0] load_owner_q1;
  reg [OWNER_W-1:0] load_owner_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_v_q1 <= 1'b0;
      load_v_q2 <= 1'b0;
    end else begin
      load_v_q1 <= load_issue;
      load_v_q2 <= load_v_q1;
    end
  end

  always @(posedge clk) begin
    load_row_q1   <= load_next;
    load_first_q1 <= load_layer0;
    load_owner_q1 <= load_owner;
    load_row_q2   <= load_row_q1;
    load_first_q2 <= load_first_q1;
    load_owner_q2 <= load_owner_q1;
  end

  assign load_arrive = load_v_q2;
  assign load_arrive_row = load_row_q2;
  assign load_arrive_owner = load_owner_q2;

  // Pack row i as Y columns 0..i on lanes 0..i and A columns i..L-1 on lanes
  // i+1..L, so a pivot row and its targets line up lane by lane. A row whose
  // diagonal of B is zero is an absent layer and goes in as the identity row
  // with a zero row of D.
  localparam [UST_CWIDE_W-1:0] LOAD_ONE = {UST_WIDE_ZERO, UST_WIDE_ONE};
  wire [A_W-1:0] load_pack;
  wire load_absent_row;
  wire [UST_CWIDE_W-1:0] load_d_low = user_d_data[UST_CWIDE_W-1:0];
  wire [UST_CWIDE_W-1:0] load_d_high = user_d_data[D_W-1:UST_CWIDE_W];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pack
      localparam [IDX_W-1:0] LANE = lane;
      wire [UST_CWIDE_W-1:0] load_gram;
      wire [UST_CWIDE_W-1:0] load_y;
      if (lane == 0) begin : g_first
        assign load_gram = {UST_CWIDE_W{1'b0}};
      end else begin : g_rest
        assign load_gram = mem_chol_mem_rdata[(lane-1)*UST_CWIDE_W+:UST_CWIDE_W];
      end
      assign load_y = (LANE == load_first_q2) ? load_d_low :
          ((LANE == load_first_q2 + 1'b1) ? load_d_high : {UST_CWIDE_W{1'b0}});
      // lane 0 always holds a Y entry
      /* verilator lint_off UNSIGNED */
      assign load_pack[lane*UST_CWIDE_W+:UST_CWIDE_W] = load_absent_row ?
          ((LANE == load_row_q2 + 1'b1) ? LOAD_ONE : {UST_CWIDE_W{1'b0}}) :
          ((LANE <= load_row_q2) ? load_y :
          ((LANE <= load_pack_rows) ? load_gram : {UST_CWIDE_W{1'b0}}));
      /* verilator lint_on UNSIGNED */
    end
  endgenerate

  reg load_valid;
  reg [OWNER_W-1:0] load_valid_owner;
  reg [IDX_W-1:0] load_row;
  reg [A_W-1:0] load_packed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= load_v_q2;
    end
  end

  reg load_absent;

  always @(posedge clk) begin
    load_row <= load_row_q2;
    load_valid_owner <= load_owner_q2;
    load_absent <= load_absent_row;
    if (load_v_q2) begin
      load_packed <= load_pack;
    end
  end

  // Diagonal of B. Its lane is decoded a cycle ahead, so that the read data
  // meets only an AND-OR select on its way to the trace adder.
  reg [UST_L_MAX-1:0] load_diag_sel_q2;
  reg [UST_WIDE_W-1:0] load_diag_pick;
  integer diag_lane;

  always @(posedge clk) begin
    for (diag_lane = 0; diag_lane < UST_L_MAX; diag_lane = diag_lane + 1) begin
      load_diag_sel_q2[diag_lane] <= (load_row_q1[ROW_ADDR_W-1:0] == diag_lane[ROW_ADDR_W-1:0]);
    end
  end

  always @(*) begin
    load_diag_pick = {UST_WIDE_W{1'b0}};
    for (diag_lane = 0; diag_lane < UST_L_MAX; diag_lane = diag_lane + 1) begin
      load_diag_pick = load_diag_pick | ({UST_WIDE_W{load_diag_sel_q2[diag_lane]}} &
          mem_chol_mem_rdata[diag_lane*UST_CWIDE_W+:UST_WIDE_W]);
    end
  end

  assign load_bdiag = load_diag_pick;
  assign load_absent_row = (load_diag_pick[UST_WIDE_W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});

endmodule
