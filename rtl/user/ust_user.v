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
  localparam ROWBUF_DEPTH = 4 * UST_L_MAX;
  localparam T_DEPTH = 4 * UST_L_MAX;
  localparam T_ADDR_W = LAYER_W + 2;
  localparam D_W = 2 * CW;
  localparam PC_W = 8;
  localparam WORD_W = 29;

  // register file map, shared with the microprogram
  localparam RF_ADDR_W = 6;
  localparam RF_REGS = 64;
  localparam [RF_ADDR_W-1:0] RG_SIG = 6'd22;
  localparam [RF_ADDR_W-1:0] RG_WSR = 6'd25;
  localparam [RF_ADDR_W-1:0] RG_WSRP = 6'd26;
  localparam [RF_ADDR_W-1:0] RG_THR = 6'd27;
  localparam [RF_ADDR_W-1:0] RG_GUARDV = 6'd28;
  localparam [RF_ADDR_W-1:0] RG_DIFF = 6'd29;
  localparam [RF_ADDR_W-1:0] RG_THV = 6'd30;
  localparam [RF_ADDR_W-1:0] RG_GUARDC = 6'd61;
  localparam [RF_ADDR_W-1:0] RG_ONE = 6'd62;
  localparam [RF_ADDR_W-1:0] RG_ZERO = 6'd63;

  // 1 - 2^-10
  localparam [W-1:0] GUARD_FACTOR = 32'h3f7f_c000;

  // microprogram word
  localparam [2:0] OP_END = 3'd0;
  localparam [2:0] OP_CMUL = 3'd1;
  localparam [2:0] OP_CADD = 3'd2;
  localparam [2:0] OP_RSQ = 3'd3;
  localparam [2:0] OP_LOG = 3'd4;
  localparam [2:0] OP_STT = 3'd5;
  localparam [2:0] OP_STD = 3'd6;

  // users run through the microprogram in lockstep groups of this size
  localparam CTX = 4;
  localparam CTX_W = 2;
  localparam PHYS_W = CTX_W + RF_ADDR_W;
  localparam RF_DEPTH = CTX * RF_REGS;
  localparam [RF_ADDR_W-1:0] RG_SHARED_LO = 6'd25;
  localparam [RF_ADDR_W-1:0] RG_SHARED_HI = 6'd30;
  localparam [CTX_W-1:0] CTX_LAST = {CTX_W{1'b1}};
  localparam integer IX_X00 = 14;
  localparam integer IX_SIG = 22;
  localparam integer IX_ALPHA = 23;

  // cycles per layer, long enough for a sum to come back through the adder before its next
  // term; the ten pairs of four rows fit in it two at a time
  localparam [2:0] ACC_PERIOD = UST_ADD_LAT + 2;
  localparam [4:0] DRAIN_CYCLES = UST_CMUL_LAT + UST_ADD_LAT + 3;

  // front end: rows and R'
  localparam [2:0] AC_IDLE = 3'd0;
  localparam [2:0] AC_SEL = 3'd1;
  localparam [2:0] AC_WAIT = 3'd2;
  localparam [2:0] AC_LOAD = 3'd3;
  localparam [2:0] AC_ACC = 3'd4;
  localparam [2:0] AC_DRAIN = 3'd5;
  localparam [2:0] AC_HOLD = 3'd6;

  // back end: microprogram
  localparam [2:0] PG_IDLE = 3'd0;
  localparam [2:0] PG_WAIT = 3'd1;
  localparam [2:0] PG_RUN = 3'd2;
  localparam [2:0] PG_CHECK = 3'd3;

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
  output reg [CW-1:0] user_t_data;
  output reg [D_W-1:0] user_d_data;
  output reg user_done;
  output reg [W-1:0] user_wsr;
  output reg user_guard_fail;
  output reg user_converged;
  output reg user_numeric;

  function wide_nonpos;
    input [W-1:0] x;
    begin
      wide_nonpos = x[W-1] | (x[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
    end
  endfunction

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


  // front end state
  reg [2:0] acc_state;
  reg [USER_W-1:0] acc_user;
  reg [CTX_W-1:0] acc_ctx;
  reg acc_last;
  reg acc_partial;
  reg [2:0] acc_nrx;
  reg acc_d2;
  reg [DIM_W-1:0] acc_row0;
  reg [LAYER_W-1:0] acc_layer0;
  wire [LAYER_W-1:0] acc_layer1 = acc_layer0 + 1'b1;
  reg [2:0] load_count;
  reg [DIM_W-1:0] acc_layer;
  reg [2:0] acc_slot;
  reg [4:0] drain_count;

  // group handed from the front end to the back end
  reg [CTX-1:0] group_valid;
  reg [CTX-1:0] group_d2;
  reg [LAYER_W*CTX-1:0] group_layer0;
  reg [W*CTX-1:0] group_alpha;
  reg [W*CTX-1:0] group_sigma2;

  // back end state
  reg [2:0] prog_state;
  reg prog_fin;
  reg prog_last;
  reg user_iter_ge2;
  reg [PC_W-1:0] prog_pc;
  reg [CTX_W-1:0] prog_ctx;
  reg [CTX-1:0] prog_valid;
  reg [CTX-1:0] prog_d2;
  reg [LAYER_W*CTX-1:0] prog_layer0;
  reg [RF_DEPTH-1:0] prog_pending;

  wire user_go = ctl_user_start && (acc_state == AC_IDLE) && (prog_state == PG_IDLE);

  wire [2:0] sel_nrx = ctl_user_nrx[3*acc_user+:3];
  wire [1:0] sel_nstr = ctl_user_nstr[2*acc_user+:2];
  wire [DIM_W-1:0] sel_row0 = ctl_user_row0[DIM_W*acc_user+:DIM_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // layers and rows of a valid job stay below L_max and N_max
  wire [DIM_W-1:0] sel_layer0 = ctl_user_layer0[DIM_W*acc_user+:DIM_W];
  wire [DIM_W-1:0] load_major = acc_row0 + {{(DIM_W - 3) {1'b0}}, load_count};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W-1:0] sel_alpha = ctl_user_alpha[W*acc_user+:W];
  wire [W-1:0] sel_sigma2 = ctl_user_sigma2[W*acc_user+:W];
  wire acc_init = (acc_state == AC_SEL);
  wire take = (acc_state == AC_HOLD) && (prog_state == PG_WAIT);

  // row load
  reg [UST_RD_LAT-1:0] load_vld_pipe;
  reg [2*UST_RD_LAT-1:0] load_row_pipe;
  wire [DIM_W:0] acc_rows_end = {1'b0, acc_row0} + {{(DIM_W - 2) {1'b0}}, acc_nrx};
  wire acc_rows_ready = ({1'b0, mac_hv_rows} >= acc_rows_end);
  wire load_issue = (acc_state == AC_LOAD) && (load_count != acc_nrx);
  wire load_capture = load_vld_pipe[UST_RD_LAT-1];
  wire [1:0] load_capture_row = load_row_pipe[2*UST_RD_LAT-1-:2];

  assign user_mem_req = load_issue;
  assign user_mem_region = UST_RGN_HVS;
  assign user_mem_buf = 1'b0;
  assign user_mem_col = 1'b0;
  assign user_mem_major = load_major[UST_IDX_W-1:0];
  assign user_mem_minor = {UST_IDX_W{1'b0}};

  // accumulation of R', two pairs a cycle on two lanes
  reg [3:0] acc_pairs;

  always @(*) begin
    case (acc_nrx)
      3'd1: acc_pairs = 4'd1;
      3'd2: acc_pairs = 4'd3;
      3'd3: acc_pairs = 4'd6;
      default: acc_pairs = 4'd10;
    endcase
  end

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

  wire [3:0] acc_pair0 = {acc_slot, 1'b0};
  wire [3:0] acc_pair1 = {acc_slot, 1'b1};
  wire [3:0] acc_rows0 = pair_rows(acc_pair0);
  wire [3:0] acc_rows1 = pair_rows(acc_pair1);
  wire [LAYER_W-1:0] acc_layer_idx = acc_layer[LAYER_W-1:0];
  wire [USER_W-1:0] acc_layer_user = ctl_layer_user[USER_W*acc_layer_idx+:USER_W];
  wire acc_in = (acc_state == AC_ACC);
  wire acc_end = acc_in && (acc_layer == ctl_job_l);
  wire acc_own = (acc_layer_user == acc_user);
  wire acc_run = acc_in && !acc_end && !acc_own;
  wire acc_issue0 = acc_run && (acc_pair0 < acc_pairs);
  wire acc_issue1 = acc_run && (acc_pair1 < acc_pairs);
  wire acc_layer_done = acc_in && !acc_end && (acc_own || (acc_slot == ACC_PERIOD - 3'd1));
  wire acc_group_end = (acc_ctx == CTX_LAST) || acc_last;

  // front end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state <= AC_IDLE;
      acc_user <= {USER_W{1'b0}};
      acc_ctx <= {CTX_W{1'b0}};
      acc_last <= 1'b0;
      acc_partial <= 1'b0;
      load_count <= 3'd0;
      acc_layer <= {DIM_W{1'b0}};
      acc_slot <= 3'd0;
      drain_count <= 5'd0;
      group_valid <= {CTX{1'b0}};
    end else begin
      case (acc_state)
        AC_IDLE: begin
          if (user_go) begin
            acc_state <= AC_SEL;
            acc_user <= {USER_W{1'b0}};
            acc_ctx <= {CTX_W{1'b0}};
            group_valid <= {CTX{1'b0}};
          end
        end
        AC_SEL: begin
          acc_last <= ({{(DIM_W - USER_W) {1'b0}}, acc_user} + 1'b1 == ctl_job_k);
          group_valid[acc_ctx] <= 1'b1;
          acc_state <= AC_WAIT;
        end
        AC_WAIT: begin
          load_count <= 3'd0;
          // an idle microprogram takes the users already summed rather than wait for more rows
          if (acc_rows_ready) begin
            acc_state <= AC_LOAD;
          end else if (acc_ctx != {CTX_W{1'b0}} && prog_state == PG_WAIT) begin
            acc_state <= AC_DRAIN;
            acc_partial <= 1'b1;
            drain_count <= 5'd0;
            group_valid[acc_ctx] <= 1'b0;
          end
        end
        AC_LOAD: begin
          if (load_issue) begin
            load_count <= load_count + 3'd1;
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
              acc_user  <= acc_user + 1'b1;
              acc_ctx   <= acc_ctx + 1'b1;
            end
          end else if (acc_layer_done) begin
            acc_layer <= acc_layer + 1'b1;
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
            acc_ctx <= {CTX_W{1'b0}};
            if (acc_partial) begin
              acc_state <= AC_SEL;
            end else if (acc_last) begin
              acc_state <= AC_IDLE;
            end else begin
              acc_state <= AC_SEL;
              acc_user  <= acc_user + 1'b1;
            end
          end
        end
        default: acc_state <= AC_IDLE;
      endcase
    end
  end

  // context of the user in the front end, and its group entry
  always @(posedge clk) begin
    if (acc_init) begin
      acc_nrx <= sel_nrx;
      acc_d2 <= (sel_nstr == 2'd2);
      acc_row0 <= sel_row0;
      acc_layer0 <= sel_layer0[LAYER_W-1:0];
      group_d2[acc_ctx] <= (sel_nstr == 2'd2);
      group_layer0[LAYER_W*acc_ctx+:LAYER_W] <= sel_layer0[LAYER_W-1:0];
      group_alpha[W*acc_ctx+:W] <= sel_alpha;
      group_sigma2[W*acc_ctx+:W] <= sel_sigma2;
    end
  end

  // row buffer and the accumulators of the group being filled
  reg [CW-1:0] user_rowbuf[0:ROWBUF_DEPTH-1];
  reg [CW-1:0] acc_r[0:CTX*16-1];
  reg [CW-1:0] acc_x[0:CTX*8-1];

  wire [CTX_W+3:0] lane0_read_tag;
  wire lane0_wb;
  wire [CTX_W+3:0] lane0_wb_tag;
  wire [CW-1:0] lane0_wb_data;
  wire [CTX_W+3:0] lane1_read_tag;
  wire lane1_wb;
  wire [CTX_W+3:0] lane1_wb_tag;
  wire [CW-1:0] lane1_wb_data;

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane0 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue0),
      .lane_a(user_rowbuf[{acc_rows0[3:2], acc_layer_idx}]),
      .lane_b(user_rowbuf[{acc_rows0[1:0], acc_layer_idx}]),
      .lane_tag({acc_ctx, acc_pair0}),
      .lane_read_tag(lane0_read_tag),
      .lane_acc(acc_r[lane0_read_tag]),
      .lane_wb(lane0_wb),
      .lane_wb_tag(lane0_wb_tag),
      .lane_wb_data(lane0_wb_data)
  );

  ust_user_lane #(
      .TAG_W(CTX_W + 4)
  ) u_lane1 (
      .clk(clk),
      .rst_n(rst_n),
      .lane_issue(acc_issue1),
      .lane_a(user_rowbuf[{acc_rows1[3:2], acc_layer_idx}]),
      .lane_b(user_rowbuf[{acc_rows1[1:0], acc_layer_idx}]),
      .lane_tag({acc_ctx, acc_pair1}),
      .lane_read_tag(lane1_read_tag),
      .lane_acc(acc_r[lane1_read_tag]),
      .lane_wb(lane1_wb),
      .lane_wb_tag(lane1_wb_tag),
      .lane_wb_data(lane1_wb_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_vld_pipe <= {UST_RD_LAT{1'b0}};
    end else begin
      load_vld_pipe <= {load_vld_pipe[UST_RD_LAT-2:0], load_issue};
    end
  end

  integer pair_idx;
  integer lane;

  always @(posedge clk) begin
    load_row_pipe <= {load_row_pipe[2*UST_RD_LAT-3:0], load_count[1:0]};

    // sums start from sigma^2 on the diagonal
    if (acc_init) begin
      for (pair_idx = 0; pair_idx < 16; pair_idx = pair_idx + 1) begin
        acc_r[{acc_ctx, pair_idx[3:0]}] <= {CW{1'b0}};
      end
      acc_r[{acc_ctx, 4'd0}] <= {{W{1'b0}}, sel_sigma2};
      acc_r[{acc_ctx, 4'd2}] <= {{W{1'b0}}, sel_sigma2};
      acc_r[{acc_ctx, 4'd5}] <= {{W{1'b0}}, sel_sigma2};
      acc_r[{acc_ctx, 4'd9}] <= {{W{1'b0}}, sel_sigma2};
      for (pair_idx = 0; pair_idx < 8; pair_idx = pair_idx + 1) begin
        acc_x[{acc_ctx, pair_idx[2:0]}] <= {CW{1'b0}};
      end
    end
    if (lane0_wb) acc_r[lane0_wb_tag] <= lane0_wb_data;
    if (lane1_wb) acc_r[lane1_wb_tag] <= lane1_wb_data;

    if (load_capture) begin
      for (lane = 0; lane < UST_L_MAX; lane = lane + 1) begin
        user_rowbuf[{load_capture_row, lane[LAYER_W-1:0]}] <= mem_user_mem_rdata[CW*lane+:CW];
      end
      acc_x[{acc_ctx, load_capture_row, 1'b0}] <= mem_user_mem_rdata[CW*acc_layer0+:CW];
      acc_x[{
        acc_ctx, load_capture_row, 1'b1
      }] <= acc_d2 ? mem_user_mem_rdata[CW*acc_layer1+:CW] : {CW{1'b0}};
    end
  end

  // microprogram fetch and decode
  wire [WORD_W-1:0] prog_word;
  wire [  PC_W-1:0] prog_user_pc;

  ust_user_prog u_prog (
      .prog_pc(prog_pc),
      .prog_word(prog_word),
      .prog_user_pc(prog_user_pc)
  );

  wire [2:0] ins_op = prog_word[28:26];
  wire ins_conj = prog_word[25];
  wire ins_neg = prog_word[24];
  wire ins_piv = prog_word[23];
  wire ins_d2 = prog_word[22];
  wire ins_d1 = prog_word[21];
  wire ins_slot = prog_word[20];
  wire [1:0] ins_col = prog_word[19:18];
  wire [RF_ADDR_W-1:0] ins_dst = prog_word[17:12];
  wire [RF_ADDR_W-1:0] ins_sa = prog_word[11:6];
  wire [RF_ADDR_W-1:0] ins_sb = prog_word[5:0];

  // shared registers live in bank 0
  function [PHYS_W-1:0] phys;
    input [CTX_W-1:0] ctx;
    input [RF_ADDR_W-1:0] addr;
    begin
      if (addr >= RG_SHARED_LO && addr <= RG_SHARED_HI) phys = {{CTX_W{1'b0}}, addr};
      else phys = {ctx, addr};
    end
  endfunction

  wire [PHYS_W-1:0] ins_pa = phys(prog_ctx, ins_sa);
  wire [PHYS_W-1:0] ins_pb = phys(prog_ctx, ins_sb);
  wire [PHYS_W-1:0] ins_pd = phys(prog_ctx, ins_dst);
  wire [LAYER_W-1:0] ins_layer0 = prog_layer0[LAYER_W*prog_ctx+:LAYER_W];

  wire prog_run = (prog_state == PG_RUN);
  wire ins_end = (ins_op == OP_END);
  wire [CTX-1:0] ins_active = prog_valid & (ins_d2 ? prog_d2 : ins_d1 ? ~prog_d2 : {CTX{1'b1}});
  wire ins_skip = !ins_active[prog_ctx];
  wire ins_uses_b = (ins_op == OP_CMUL) || (ins_op == OP_CADD) || (ins_op == OP_STD);
  wire ins_writes = (ins_op == OP_CMUL) || (ins_op == OP_CADD) || (ins_op == OP_RSQ) ||
      (ins_op == OP_LOG);
  wire ins_hazard = prog_pending[ins_pa] || (ins_uses_b && prog_pending[ins_pb]) ||
      (ins_writes && prog_pending[ins_pd]);
  wire prog_issue = prog_run && !ins_end && !ins_skip && !ins_hazard;
  wire prog_step = prog_run && !ins_end && (ins_skip || !ins_hazard);
  wire prog_finish = prog_run && ins_end && (prog_pending == {RF_DEPTH{1'b0}});
  // the next context that runs this instruction, or the next instruction
  reg [CTX_W-1:0] ctx_next;
  reg ctx_more;
  integer ctx_scan;

  always @(*) begin
    ctx_next = {CTX_W{1'b0}};
    ctx_more = 1'b0;
    for (ctx_scan = CTX - 1; ctx_scan >= 0; ctx_scan = ctx_scan - 1) begin
      if (ins_active[ctx_scan] && ctx_scan > prog_ctx) begin
        ctx_next = ctx_scan[CTX_W-1:0];
        ctx_more = 1'b1;
      end
    end
  end

  wire ins_none = (ins_active == {CTX{1'b0}});

  // register file reads
  wire [CW*CTX-1:0] bank_read_a;
  wire [CW*CTX-1:0] bank_read_b;
  wire [CW*CTX-1:0] bank_sigma;
  wire [W-1:0] rf_wsr;
  wire rf_thr_set;
  wire [W-1:0] rf_guard;
  wire [W-1:0] rf_diff;
  wire [W-1:0] rf_thv;
  wire [CTX_W-1:0] ins_bank_a = ins_pa[PHYS_W-1:RF_ADDR_W];
  wire [CTX_W-1:0] ins_bank_b = ins_pb[PHYS_W-1:RF_ADDR_W];
  reg [CW-1:0] rf_read_a;
  reg [CW-1:0] rf_read_b;

  always @(*) begin
    case (ins_sa)
      RG_GUARDC: rf_read_a = {{W{1'b0}}, GUARD_FACTOR};
      RG_ONE: rf_read_a = {{W{1'b0}}, UST_WIDE_ONE};
      RG_ZERO: rf_read_a = {CW{1'b0}};
      default: rf_read_a = bank_read_a[CW*ins_bank_a+:CW];
    endcase
    case (ins_sb)
      RG_GUARDC: rf_read_b = {{W{1'b0}}, GUARD_FACTOR};
      RG_ONE: rf_read_b = {{W{1'b0}}, UST_WIDE_ONE};
      RG_ZERO: rf_read_b = {CW{1'b0}};
      default: rf_read_b = bank_read_b[CW*ins_bank_b+:CW];
    endcase
  end

  wire [CW-1:0] rf_read_b_signed = ins_neg ? {~rf_read_b[CW-1], rf_read_b[CW-2:W], ~rf_read_b[W-1],
      rf_read_b[W-2:0]} : rf_read_b;

  // operand stage
  reg cmul_vld_s1;
  reg [PHYS_W-1:0] cmul_dst_s1;
  reg [CW-1:0] cmul_a_s1;
  reg [CW-1:0] cmul_b_s1;
  reg cmul_conj_s1;
  reg cadd_vld_s1;
  reg cadd_piv_s1;
  reg [PHYS_W-1:0] cadd_dst_s1;
  reg [CW-1:0] cadd_a_s1;
  reg [CW-1:0] cadd_b_s1;
  reg rsq_vld_s1;
  reg [PHYS_W-1:0] rsq_dst_s1;
  reg [W-1:0] rsq_a_s1;
  reg log_vld_s1;
  reg [PHYS_W-1:0] log_dst_s1;
  reg [W-1:0] log_a_s1;
  reg t_wr_s1;
  reg [T_ADDR_W-1:0] t_wr_addr_s1;
  reg [CW-1:0] t_wr_data_s1;
  reg d_wr_s1;
  reg [LAYER_W-1:0] d_wr_addr_s1;
  reg [D_W-1:0] d_wr_data_s1;

  // unit outputs and their tags
  wire [CW-1:0] cmul_y;
  wire [CW-1:0] cadd_y;
  wire [W-1:0] rsq_y;
  wire [W-1:0] log_y;
  reg [UST_CMUL_LAT-1:0] cmul_vld_pipe;
  reg [PHYS_W*UST_CMUL_LAT-1:0] cmul_dst_pipe;
  reg [UST_ADD_LAT-1:0] cadd_vld_pipe;
  reg [UST_ADD_LAT-1:0] cadd_piv_pipe;
  reg [PHYS_W*UST_ADD_LAT-1:0] cadd_dst_pipe;
  reg [UST_RSQRT_LAT-1:0] rsq_vld_pipe;
  reg [PHYS_W*UST_RSQRT_LAT-1:0] rsq_dst_pipe;
  reg [UST_LOG2_LAT-1:0] log_vld_pipe;
  reg [PHYS_W*UST_LOG2_LAT-1:0] log_dst_pipe;

  wire cmul_wb = cmul_vld_pipe[UST_CMUL_LAT-1];
  wire [PHYS_W-1:0] cmul_out_dst = cmul_dst_pipe[PHYS_W*UST_CMUL_LAT-1-:PHYS_W];
  wire cadd_wb = cadd_vld_pipe[UST_ADD_LAT-1];
  wire cadd_out_piv = cadd_piv_pipe[UST_ADD_LAT-1];
  wire [PHYS_W-1:0] cadd_out_dst = cadd_dst_pipe[PHYS_W*UST_ADD_LAT-1-:PHYS_W];
  wire rsq_wb = rsq_vld_pipe[UST_RSQRT_LAT-1];
  wire [PHYS_W-1:0] rsq_out_dst = rsq_dst_pipe[PHYS_W*UST_RSQRT_LAT-1-:PHYS_W];
  wire log_wb = log_vld_pipe[UST_LOG2_LAT-1];
  wire [PHYS_W-1:0] log_out_dst = log_dst_pipe[PHYS_W*UST_LOG2_LAT-1-:PHYS_W];

  // a pivot at or below zero is replaced by the user's sigma^2
  wire cadd_fix = cadd_out_piv && wide_nonpos(cadd_y[W-1:0]);
  wire [CTX_W-1:0] cadd_out_ctx = cadd_out_dst[PHYS_W-1:RF_ADDR_W];
  wire [CW-1:0] cadd_wb_data = cadd_fix ? bank_sigma[CW*cadd_out_ctx+:CW] : cadd_y;

  ust_cmul u_cmul (
      .clk(clk),
      .a(cmul_a_s1),
      .b(cmul_b_s1),
      .conj_b(cmul_conj_s1),
      .y(cmul_y)
  );

  ust_cadd u_cadd (
      .clk(clk),
      .a  (cadd_a_s1),
      .b  (cadd_b_s1),
      .y  (cadd_y)
  );

  ust_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (rsq_a_s1),
      .y  (rsq_y)
  );

  ust_fp_log2 u_log2 (
      .clk(clk),
      .a  (log_a_s1),
      .y  (log_y)
  );

  // back end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_state <= PG_IDLE;
      prog_fin <= 1'b0;
      prog_last <= 1'b0;
      prog_pc <= {PC_W{1'b0}};
      prog_ctx <= {CTX_W{1'b0}};
      prog_valid <= {CTX{1'b0}};
      user_iter_ge2 <= 1'b0;
      user_done <= 1'b0;
      user_guard_fail <= 1'b0;
      user_converged <= 1'b0;
      user_numeric <= 1'b0;
    end else begin
      user_done <= 1'b0;
      if (cadd_wb && cadd_fix) begin
        user_numeric <= 1'b1;
      end
      case (prog_state)
        PG_IDLE: begin
          if (user_go) begin
            prog_state <= PG_WAIT;
            user_iter_ge2 <= (ctl_user_iter > {{(UST_ITER_W - 1) {1'b0}}, 1'b1});
            user_guard_fail <= 1'b0;
            user_converged <= 1'b0;
            user_numeric <= 1'b0;
          end
        end
        PG_WAIT: begin
          if (take) begin
            prog_state <= PG_RUN;
            prog_fin <= 1'b0;
            prog_last <= acc_last && !acc_partial;
            prog_pc <= prog_user_pc;
            prog_ctx <= {CTX_W{1'b0}};
            prog_valid <= group_valid;
          end
        end
        PG_RUN: begin
          if (prog_step) begin
            if (ctx_more && !ins_none) begin
              prog_ctx <= ctx_next;
            end else begin
              prog_ctx <= {CTX_W{1'b0}};
              prog_pc  <= prog_pc + 1'b1;
            end
          end
          if (prog_finish) begin
            if (prog_fin) begin
              prog_state <= PG_CHECK;
            end else if (prog_last) begin
              prog_fin <= 1'b1;
              prog_pc <= {PC_W{1'b0}};
              prog_ctx <= {CTX_W{1'b0}};
              prog_valid <= {{(CTX - 1) {1'b0}}, 1'b1};
            end else begin
              prog_state <= PG_WAIT;
            end
          end
        end
        PG_CHECK: begin
          prog_state <= PG_IDLE;
          user_done  <= 1'b1;
          if (user_iter_ge2) begin
            if (wide_lt(rf_wsr, rf_guard)) begin
              user_guard_fail <= 1'b1;
            end else if (rf_thr_set && !wide_lt(rf_thv, rf_diff)) begin
              user_converged <= 1'b1;
            end
          end
        end
        default: prog_state <= PG_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      prog_d2 <= group_d2;
      prog_layer0 <= group_layer0;
    end
  end

  // scoreboard
  reg [RF_DEPTH-1:0] pending_set;
  reg [RF_DEPTH-1:0] pending_clr;

  always @(*) begin
    pending_set = {RF_DEPTH{1'b0}};
    pending_clr = {RF_DEPTH{1'b0}};
    if (prog_issue && ins_writes) pending_set[ins_pd] = 1'b1;
    if (cmul_wb) pending_clr[cmul_out_dst] = 1'b1;
    if (cadd_wb) pending_clr[cadd_out_dst] = 1'b1;
    if (rsq_wb) pending_clr[rsq_out_dst] = 1'b1;
    if (log_wb) pending_clr[log_out_dst] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_pending <= {RF_DEPTH{1'b0}};
      cmul_vld_s1 <= 1'b0;
      cadd_vld_s1 <= 1'b0;
      rsq_vld_s1 <= 1'b0;
      log_vld_s1 <= 1'b0;
      t_wr_s1 <= 1'b0;
      d_wr_s1 <= 1'b0;
      cmul_vld_pipe <= {UST_CMUL_LAT{1'b0}};
      cadd_vld_pipe <= {UST_ADD_LAT{1'b0}};
      rsq_vld_pipe <= {UST_RSQRT_LAT{1'b0}};
      log_vld_pipe <= {UST_LOG2_LAT{1'b0}};
    end else begin
      prog_pending <= (prog_pending | pending_set) & ~pending_clr;
      cmul_vld_s1 <= prog_issue && ins_op == OP_CMUL;
      cadd_vld_s1 <= prog_issue && ins_op == OP_CADD;
      rsq_vld_s1 <= prog_issue && ins_op == OP_RSQ;
      log_vld_s1 <= prog_issue && ins_op == OP_LOG;
      t_wr_s1 <= prog_issue && ins_op == OP_STT;
      d_wr_s1 <= prog_issue && ins_op == OP_STD;
      cmul_vld_pipe <= {cmul_vld_pipe[UST_CMUL_LAT-2:0], cmul_vld_s1};
      cadd_vld_pipe <= {cadd_vld_pipe[UST_ADD_LAT-2:0], cadd_vld_s1};
      rsq_vld_pipe <= {rsq_vld_pipe[UST_RSQRT_LAT-2:0], rsq_vld_s1};
      log_vld_pipe <= {log_vld_pipe[UST_LOG2_LAT-2:0], log_vld_s1};
    end
  end

  // operands and tags
  always @(posedge clk) begin
    cmul_a_s1 <= rf_read_a;
    cmul_b_s1 <= rf_read_b;
    cmul_conj_s1 <= ins_conj;
    cmul_dst_s1 <= ins_pd;
    cadd_a_s1 <= rf_read_a;
    cadd_b_s1 <= rf_read_b_signed;
    cadd_piv_s1 <= ins_piv;
    cadd_dst_s1 <= ins_pd;
    rsq_a_s1 <= rf_read_a[W-1:0];
    rsq_dst_s1 <= ins_pd;
    log_a_s1 <= rf_read_a[W-1:0];
    log_dst_s1 <= ins_pd;
    t_wr_addr_s1 <= {ins_layer0 + {{(LAYER_W - 1) {1'b0}}, ins_slot}, ins_col};
    t_wr_data_s1 <= rf_read_a;
    d_wr_addr_s1 <= ins_layer0 + {{(LAYER_W - 1) {1'b0}}, ins_slot};
    d_wr_data_s1 <= {rf_read_b, rf_read_a};

    cmul_dst_pipe <= {cmul_dst_pipe[PHYS_W*(UST_CMUL_LAT-1)-1:0], cmul_dst_s1};
    cadd_piv_pipe <= {cadd_piv_pipe[UST_ADD_LAT-2:0], cadd_piv_s1};
    cadd_dst_pipe <= {cadd_dst_pipe[PHYS_W*(UST_ADD_LAT-1)-1:0], cadd_dst_s1};
    rsq_dst_pipe <= {rsq_dst_pipe[PHYS_W*(UST_RSQRT_LAT-1)-1:0], rsq_dst_s1};
    log_dst_pipe <= {log_dst_pipe[PHYS_W*(UST_LOG2_LAT-1)-1:0], log_dst_s1};
  end

  // register file banks, one per user of the group, shared registers in bank 0
  genvar bank;

  generate
    for (bank = 0; bank < CTX; bank = bank + 1) begin : g_bank
      reg [CW-1:0] bank_rf[0:RF_REGS-1];
      integer reg_idx;

      always @(posedge clk) begin
        if (take) begin
          for (reg_idx = 0; reg_idx < 10; reg_idx = reg_idx + 1) begin
            bank_rf[reg_idx] <= acc_r[bank*16+reg_idx];
          end
          for (reg_idx = 0; reg_idx < 8; reg_idx = reg_idx + 1) begin
            bank_rf[IX_X00+reg_idx] <= acc_x[bank*8+reg_idx];
          end
          bank_rf[IX_SIG]   <= {{W{1'b0}}, group_sigma2[W*bank+:W]};
          bank_rf[IX_ALPHA] <= {{W{1'b0}}, group_alpha[W*bank+:W]};
        end

        if (cmul_wb && cmul_out_dst[PHYS_W-1:RF_ADDR_W] == bank) begin
          bank_rf[cmul_out_dst[RF_ADDR_W-1:0]] <= cmul_y;
        end
        if (cadd_wb && cadd_out_dst[PHYS_W-1:RF_ADDR_W] == bank) begin
          bank_rf[cadd_out_dst[RF_ADDR_W-1:0]] <= cadd_wb_data;
        end
        if (rsq_wb && rsq_out_dst[PHYS_W-1:RF_ADDR_W] == bank) begin
          bank_rf[rsq_out_dst[RF_ADDR_W-1:0]] <= {{W{1'b0}}, rsq_y};
        end
        if (log_wb && log_out_dst[PHYS_W-1:RF_ADDR_W] == bank) begin
          bank_rf[log_out_dst[RF_ADDR_W-1:0]] <= {{W{1'b0}}, log_y};
        end

        if (bank == 0 && user_go) begin
          bank_rf[RG_WSR] <= {CW{1'b0}};
          bank_rf[RG_THR] <= {{W{1'b0}}, ctl_job_thr};
        end
        if (bank == 0 && prog_state == PG_CHECK) begin
          bank_rf[RG_WSRP] <= bank_rf[RG_WSR];
        end
      end

      assign bank_read_a[CW*bank+:CW] = bank_rf[ins_sa];
      assign bank_read_b[CW*bank+:CW] = bank_rf[ins_sb];
      assign bank_sigma[CW*bank+:CW]  = bank_rf[RG_SIG];

      if (bank == 0) begin : g_shared
        assign rf_wsr = bank_rf[RG_WSR][W-1:0];
        assign rf_thr_set = (bank_rf[RG_THR][W-2:UST_WIDE_FRAC_W] != {UST_EXP_W{1'b0}});
        assign rf_guard = bank_rf[RG_GUARDV][W-1:0];
        assign rf_diff = bank_rf[RG_DIFF][W-1:0];
        assign rf_thv = bank_rf[RG_THV][W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (prog_state == PG_CHECK) user_wsr <= rf_wsr;
  end

  // T and D storage and read ports
  wire [CW-1:0] t_rd_data;
  wire [D_W-1:0] d_rd_data;
  reg t_rd_s1;
  reg d_rd_s1;

  ust_ram_1r1w #(
      .DEPTH(T_DEPTH),
      .WIDTH(CW)
  ) u_t_ram (
      .clk(clk),
      .wr_en(t_wr_s1),
      .wr_addr(t_wr_addr_s1),
      .wr_data(t_wr_data_s1),
      .rd_en(mac_t_req),
      .rd_addr({mac_t_layer[LAYER_W-1:0], mac_t_col}),
      .rd_data(t_rd_data)
  );

  ust_ram_1r1w #(
      .DEPTH(UST_L_MAX),
      .WIDTH(D_W)
  ) u_d_ram (
      .clk(clk),
      .wr_en(d_wr_s1),
      .wr_addr(d_wr_addr_s1),
      .wr_data(d_wr_data_s1),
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
    if (t_rd_s1) user_t_data <= t_rd_data;
    if (d_rd_s1) user_d_data <= d_rd_data;
  end

endmodule
