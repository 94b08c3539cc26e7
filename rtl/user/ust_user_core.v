module ust_user_core (
    clk,
    rst_n,
    core_clear,
    core_thr,
    core_take,
    core_group_valid,
    core_group_d2,
    core_group_layer0,
    core_group_alpha,
    core_group_sigma2,
    core_group_r,
    core_group_o,
    core_group_x,
    core_fin,
    core_begin,
    core_wsrb,
    core_save,
    core_store_hold,
    core_idle,
    core_done,
    core_store_issue,
    core_t_wr,
    core_t_addr,
    core_t_data,
    core_d_wr,
    core_d_addr,
    core_d_data,
    core_numeric,
    core_wsr,
    core_thr_set,
    core_guard,
    core_lim
);

  /* verilator lint_off UNUSEDPARAM */
  // only a few of the shared constants are used here
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = UST_WIDE_W;
  localparam CW = UST_CWIDE_W;
  localparam FW = UST_WIDE_FRAC_W;
  localparam LAYER_W = $clog2(UST_L_MAX);
  localparam T_ADDR_W = LAYER_W + 2;
  localparam D_W = 2 * CW;
  localparam PC_W = 9;
  localparam WORD_W = 29;

  // register file map, shared with the microprogram generator
  localparam RF_ADDR_W = 6;
  localparam RF_REGS = 64;
  localparam R_REGS = 10;
  localparam X_REGS = 8;
  localparam integer IX_X00 = 14;
  localparam [RF_ADDR_W-1:0] RG_R00 = 6'd0;
  localparam [RF_ADDR_W-1:0] RG_SIG = 6'd22;
  localparam [RF_ADDR_W-1:0] RG_ALPHA = 6'd23;
  localparam [RF_ADDR_W-1:0] RG_SQA = 6'd24;
  localparam [RF_ADDR_W-1:0] RG_WSR = 6'd25;
  localparam [RF_ADDR_W-1:0] RG_WSRP = 6'd26;
  localparam [RF_ADDR_W-1:0] RG_THR = 6'd27;
  localparam [RF_ADDR_W-1:0] RG_GUARDV = 6'd28;
  localparam [RF_ADDR_W-1:0] RG_LIM = 6'd29;
  localparam [RF_ADDR_W-1:0] RG_WSRB = 6'd31;
  localparam [RF_ADDR_W-1:0] RG_GUARDC = 6'd61;
  localparam [RF_ADDR_W-1:0] RG_ONE = 6'd62;
  localparam [RF_ADDR_W-1:0] RG_ZERO = 6'd63;
  localparam [RF_ADDR_W-1:0] RG_SHARED_LO = RG_WSR;
  localparam [RF_ADDR_W-1:0] RG_SHARED_HI = RG_WSRB;

  // odd-layer sums of R' are loaded into registers that the program writes before it reads
  localparam [RF_ADDR_W*R_REGS-1:0] ODD_MAP = {
    6'd52, 6'd49, 6'd45, 6'd44, 6'd43, 6'd42, 6'd41, 6'd40, 6'd39, 6'd38
  };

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

  // users of a group run through the microprogram in lockstep
  localparam CTX = 4;
  localparam CTX_W = 2;
  localparam PHYS_W = CTX_W + RF_ADDR_W;
  localparam RF_DEPTH = CTX * RF_REGS;

  localparam CO_WAIT = 1'b0;
  localparam CO_RUN = 1'b1;

  input clk;
  input rst_n;
  input core_clear;
  input [W-1:0] core_thr;
  input core_take;
  input [CTX-1:0] core_group_valid;
  input [CTX-1:0] core_group_d2;
  input [LAYER_W*CTX-1:0] core_group_layer0;
  input [W*CTX-1:0] core_group_alpha;
  input [W*CTX-1:0] core_group_sigma2;
  input [CW*R_REGS*CTX-1:0] core_group_r;
  input [CW*R_REGS*CTX-1:0] core_group_o;
  input [CW*X_REGS*CTX-1:0] core_group_x;
  input core_fin;
  input core_begin;
  input [W-1:0] core_wsrb;
  input core_save;
  input core_store_hold;
  output core_idle;
  output reg core_done;
  output core_store_issue;
  output reg core_t_wr;
  output reg [T_ADDR_W-1:0] core_t_addr;
  output reg [CW-1:0] core_t_data;
  output reg core_d_wr;
  output reg [LAYER_W-1:0] core_d_addr;
  output reg [D_W-1:0] core_d_data;
  output reg core_numeric;
  output [W-1:0] core_wsr;
  output core_thr_set;
  output [W-1:0] core_guard;
  output [W-1:0] core_lim;

  function wide_nonpos;
    input [W-1:0] x;
    begin
      wide_nonpos = x[W-1] | (x[W-2:UST_WIDE_FRAC_W] == {UST_EXP_W{1'b0}});
    end
  endfunction

  reg prog_state;
  reg prog_begin;
  reg [PC_W-1:0] prog_pc;
  reg [CTX_W-1:0] prog_ctx;
  reg [CTX-1:0] prog_valid;
  reg [CTX-1:0] prog_d2;
  reg [LAYER_W*CTX-1:0] prog_layer0;
  reg [RF_DEPTH-1:0] prog_pending;

  assign core_idle = (prog_state == CO_WAIT);

  // The instruction at prog_pc is fetched a cycle ahead into ins_*, decoded, so that neither
  // the program table nor its decode lies on the register file read.
  wire [WORD_W-1:0] fetch_word;
  wire [  PC_W-1:0] fetch_next_d1;
  wire [  PC_W-1:0] fetch_next_d2;
  wire [  PC_W-1:0] prog_begin_pc;
  wire [  PC_W-1:0] prog_user_pc;
  wire [  PC_W-1:0] prog_solo_pc;
  wire [  PC_W-1:0] fetch_pc;

  ust_user_prog u_prog (
      .prog_pc(fetch_pc),
      .prog_word(fetch_word),
      .prog_next_d1(fetch_next_d1),
      .prog_next_d2(fetch_next_d2),
      .prog_begin_pc(prog_begin_pc),
      .prog_user_pc(prog_user_pc),
      .prog_solo_pc(prog_solo_pc)
  );

  // operand sources that are constants rather than registers
  localparam [1:0] SRC_RF = 2'd0;
  localparam [1:0] SRC_GUARD = 2'd1;
  localparam [1:0] SRC_ONE = 2'd2;
  localparam [1:0] SRC_ZERO = 2'd3;

  function [1:0] source;
    input [RF_ADDR_W-1:0] addr;
    begin
      case (addr)
        RG_GUARDC: source = SRC_GUARD;
        RG_ONE: source = SRC_ONE;
        RG_ZERO: source = SRC_ZERO;
        default: source = SRC_RF;
      endcase
    end
  endfunction

  // shared registers live in bank 0
  function shared;
    input [RF_ADDR_W-1:0] addr;
    begin
      shared = (addr >= RG_SHARED_LO && addr <= RG_SHARED_HI);
    end
  endfunction

  wire [2:0] fetch_op = fetch_word[28:26];
  wire [RF_ADDR_W-1:0] fetch_dst = fetch_word[17:12];
  wire [RF_ADDR_W-1:0] fetch_sa = fetch_word[11:6];
  wire [RF_ADDR_W-1:0] fetch_sb = fetch_word[5:0];

  // decoded instruction
  reg [PC_W-1:0] ins_next_d1;
  reg [PC_W-1:0] ins_next_d2;
  reg ins_end;
  reg ins_cmul;
  reg ins_cadd;
  reg ins_rsq;
  reg ins_log;
  reg ins_stt;
  reg ins_std;
  reg ins_uses_b;
  reg ins_writes;
  reg ins_store;
  reg ins_conj;
  reg ins_neg;
  reg ins_piv;
  reg ins_d2;
  reg ins_d1;
  reg ins_slot;
  reg [1:0] ins_col;
  reg [RF_ADDR_W-1:0] ins_dst;
  reg [RF_ADDR_W-1:0] ins_sa;
  reg [RF_ADDR_W-1:0] ins_sb;
  reg ins_dst_shared;
  reg ins_sa_shared;
  reg ins_sb_shared;
  reg [1:0] ins_sa_source;
  reg [1:0] ins_sb_source;

  wire [PHYS_W-1:0] ins_pa = {ins_sa_shared ? {CTX_W{1'b0}} : prog_ctx, ins_sa};
  wire [PHYS_W-1:0] ins_pb = {ins_sb_shared ? {CTX_W{1'b0}} : prog_ctx, ins_sb};
  wire [PHYS_W-1:0] ins_pd = {ins_dst_shared ? {CTX_W{1'b0}} : prog_ctx, ins_dst};
  wire [LAYER_W-1:0] ins_layer0 = prog_layer0[LAYER_W*prog_ctx+:LAYER_W];

  wire prog_run = (prog_state == CO_RUN);
  wire [CTX-1:0] ins_active = prog_valid & (ins_d2 ? prog_d2 : ins_d1 ? ~prog_d2 : {CTX{1'b1}});
  wire ins_skip = !ins_active[prog_ctx];
  // a register written back this cycle no longer holds up an instruction
  reg [RF_DEPTH-1:0] pending_set;
  reg [RF_DEPTH-1:0] pending_clr;
  wire [RF_DEPTH-1:0] pending_now = prog_pending & ~pending_clr;
  wire ins_hazard = pending_now[ins_pa] || (ins_uses_b && pending_now[ins_pb]) ||
      (ins_writes && pending_now[ins_pd]) || (ins_store && core_store_hold);
  wire prog_issue = prog_run && !ins_end && !ins_skip && !ins_hazard;
  wire prog_step = prog_run && !ins_end && (ins_skip || !ins_hazard);
  wire prog_finish = prog_run && ins_end && (prog_pending == {RF_DEPTH{1'b0}});

  assign core_store_issue = prog_issue && ins_store;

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

  // a lone single-stream user runs the section ordered for its own latency
  wire take_solo = ((core_group_valid & (core_group_valid - 1'b1)) == {CTX{1'b0}}) &&
      ((core_group_valid & core_group_d2) == {CTX{1'b0}});

  // every instruction starts at the first user of the group
  function [CTX_W-1:0] first_ctx;
    input [CTX-1:0] valid;
    integer scan;
    begin
      first_ctx = {CTX_W{1'b0}};
      for (scan = CTX - 1; scan >= 0; scan = scan - 1) begin
        if (valid[scan]) first_ctx = scan[CTX_W-1:0];
      end
    end
  endfunction

  wire [CTX_W-1:0] ctx_first = first_ctx(prog_valid);
  wire group_any_d1 = |(prog_valid & ~prog_d2);
  wire group_any_d2 = |(prog_valid & prog_d2);
  wire [PC_W-1:0] pc_next = !group_any_d2 ? ins_next_d1 : !group_any_d1 ? ins_next_d2 :
      prog_pc + 1'b1;
  wire pc_advance = prog_step && !(ctx_more && !ins_none);

  // fetch
  wire [PC_W-1:0] pc_start = core_take ? (take_solo ? prog_solo_pc : prog_user_pc) :
      core_fin ? {PC_W{1'b0}} : prog_begin_pc;
  wire fetch_load = prog_run ? pc_advance : (core_take || core_fin || core_begin);
  assign fetch_pc = prog_run ? pc_next : pc_start;

  always @(posedge clk) begin
    if (fetch_load) begin
      ins_next_d1 <= fetch_next_d1;
      ins_next_d2 <= fetch_next_d2;
      ins_end <= (fetch_op == OP_END);
      ins_cmul <= (fetch_op == OP_CMUL);
      ins_cadd <= (fetch_op == OP_CADD);
      ins_rsq <= (fetch_op == OP_RSQ);
      ins_log <= (fetch_op == OP_LOG);
      ins_stt <= (fetch_op == OP_STT);
      ins_std <= (fetch_op == OP_STD);
      ins_uses_b <= (fetch_op == OP_CMUL) || (fetch_op == OP_CADD) || (fetch_op == OP_STD);
      ins_writes <= (fetch_op == OP_CMUL) || (fetch_op == OP_CADD) || (fetch_op == OP_RSQ) ||
          (fetch_op == OP_LOG);
      ins_store <= (fetch_op == OP_STT) || (fetch_op == OP_STD);
      ins_conj <= fetch_word[25];
      ins_neg <= fetch_word[24];
      ins_piv <= fetch_word[23];
      ins_d2 <= fetch_word[22];
      ins_d1 <= fetch_word[21];
      ins_slot <= fetch_word[20];
      ins_col <= fetch_word[19:18];
      ins_dst <= fetch_dst;
      ins_sa <= fetch_sa;
      ins_sb <= fetch_sb;
      ins_dst_shared <= shared(fetch_dst);
      ins_sa_shared <= shared(fetch_sa);
      ins_sb_shared <= shared(fetch_sb);
      ins_sa_source <= source(fetch_sa);
      ins_sb_source <= source(fetch_sb);
    end
  end

  // register file reads
  wire [CW*CTX-1:0] bank_read_a;
  wire [CW*CTX-1:0] bank_read_b;
  wire [CW*CTX-1:0] bank_sigma;
  wire [CTX_W-1:0] ins_bank_a = ins_pa[PHYS_W-1:RF_ADDR_W];
  wire [CTX_W-1:0] ins_bank_b = ins_pb[PHYS_W-1:RF_ADDR_W];
  wire [CW-1:0] fwd_read_a;
  wire [CW-1:0] fwd_read_b;
  reg [CW-1:0] rf_read_a;
  reg [CW-1:0] rf_read_b;

  always @(*) begin
    case (ins_sa_source)
      SRC_GUARD: rf_read_a = {{W{1'b0}}, GUARD_FACTOR};
      SRC_ONE:   rf_read_a = {{W{1'b0}}, UST_WIDE_ONE};
      SRC_ZERO:  rf_read_a = {CW{1'b0}};
      default:   rf_read_a = fwd_read_a;
    endcase
    case (ins_sb_source)
      SRC_GUARD: rf_read_b = {{W{1'b0}}, GUARD_FACTOR};
      SRC_ONE:   rf_read_b = {{W{1'b0}}, UST_WIDE_ONE};
      SRC_ZERO:  rf_read_b = {CW{1'b0}};
      default:   rf_read_b = fwd_read_b;
    endcase
  end

  wire [CW-1:0] rf_read_b_signed = ins_neg ? {~rf_read_b[CW-1], rf_read_b[CW-2:W], ~rf_read_b[W-1],
      rf_read_b[W-2:0]} : rf_read_b;

  // operand stage
  reg cmul_vld_s1;
  reg [PHYS_W-1:0] cmul_dst_s1;
  (* keep *) reg [W-1:0] mul_rr_a_s1;
  (* keep *) reg [W-1:0] mul_rr_b_s1;
  (* keep *) reg [W-1:0] mul_ii_a_s1;
  (* keep *) reg [W-1:0] mul_ii_b_s1;
  (* keep *) reg [W-1:0] mul_ri_a_s1;
  (* keep *) reg [W-1:0] mul_ri_b_s1;
  (* keep *) reg [W-1:0] mul_ir_a_s1;
  (* keep *) reg [W-1:0] mul_ir_b_s1;
  (* keep *) reg [FW-1:0] mul_rr_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_rr_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ii_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ii_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ri_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ri_b_cross_s1;
  (* keep *) reg [FW-1:0] mul_ir_a_cross_s1;
  (* keep *) reg [FW-1:0] mul_ir_b_cross_s1;
  reg cadd_vld_s1;
  reg cadd_piv_s1;
  reg cadd_check_s1;
  reg [PHYS_W-1:0] cadd_dst_s1;
  reg [CW-1:0] cadd_a_s1;
  reg [CW-1:0] cadd_b_s1;
  reg rsq_vld_s1;
  reg [PHYS_W-1:0] rsq_dst_s1;
  reg [W-1:0] rsq_a_s1;
  reg log_vld_s1;
  reg [PHYS_W-1:0] log_dst_s1;
  reg [W-1:0] log_a_s1;

  // unit outputs and their tags
  wire [CW-1:0] cmul_y;
  wire [CW-1:0] cadd_y;
  wire [W-1:0] rsq_y;
  wire [W-1:0] log_y;
  reg [UST_CMUL_LAT-1:0] cmul_vld_pipe;
  reg [PHYS_W*UST_CMUL_LAT-1:0] cmul_dst_pipe;
  reg [UST_ADD_LAT-1:0] cadd_vld_pipe;
  reg [UST_ADD_LAT-1:0] cadd_piv_pipe;
  reg [UST_ADD_LAT-1:0] cadd_check_pipe;
  reg [PHYS_W*UST_ADD_LAT-1:0] cadd_dst_pipe;
  reg [UST_RSQRT_LAT-1:0] rsq_vld_pipe;
  reg [PHYS_W*UST_RSQRT_LAT-1:0] rsq_dst_pipe;
  reg [UST_LOG2_LAT-1:0] log_vld_pipe;
  reg [PHYS_W*UST_LOG2_LAT-1:0] log_dst_pipe;

  wire cmul_wb = cmul_vld_pipe[UST_CMUL_LAT-1];
  wire [PHYS_W-1:0] cmul_out_dst = cmul_dst_pipe[PHYS_W*UST_CMUL_LAT-1-:PHYS_W];
  wire cadd_wb = cadd_vld_pipe[UST_ADD_LAT-1];
  wire cadd_out_piv = cadd_piv_pipe[UST_ADD_LAT-1];
  wire cadd_out_check = cadd_check_pipe[UST_ADD_LAT-1];
  wire [PHYS_W-1:0] cadd_out_dst = cadd_dst_pipe[PHYS_W*UST_ADD_LAT-1-:PHYS_W];
  wire rsq_wb = rsq_vld_pipe[UST_RSQRT_LAT-1];
  wire [PHYS_W-1:0] rsq_out_dst = rsq_dst_pipe[PHYS_W*UST_RSQRT_LAT-1-:PHYS_W];
  wire log_wb = log_vld_pipe[UST_LOG2_LAT-1];
  wire [PHYS_W-1:0] log_out_dst = log_dst_pipe[PHYS_W*UST_LOG2_LAT-1-:PHYS_W];

  // A later pivot at or below zero is replaced by the user's scaled sigma^2. The first needs no
  // check, because it is sigma^2 plus squared magnitudes, and a rounded sum of non-negative terms
  // is never below its larger term.
  wire cadd_fix = cadd_out_piv && wide_nonpos(cadd_y[W-1:0]);
  wire [CTX_W-1:0] cadd_out_ctx = cadd_out_dst[PHYS_W-1:RF_ADDR_W];
  wire [CW-1:0] cadd_wb_data = cadd_fix ? bank_sigma[CW*cadd_out_ctx+:CW] : cadd_y;

  // Any pivot of the scaled R', the first included, that saturates is flagged but kept, and so
  // is a sum whose instruction carries column 1, the lone user's NUM. The first pivot is the sum
  // that lands in R00, which no other instruction writes.
  wire cadd_sat = (cadd_out_piv || cadd_out_check) && (cadd_y[W-2:FW] == {UST_EXP_W{1'b1}});

  // A result is taken from its unit in the cycle it is written back, so that an instruction
  // waiting on it issues one cycle earlier.
  reg [CW:0] fwd_a;
  reg [CW:0] fwd_b;

  always @(*) begin
    if (cmul_wb && cmul_out_dst == ins_pa) fwd_a = {1'b1, cmul_y};
    else if (cadd_wb && cadd_out_dst == ins_pa) fwd_a = {1'b1, cadd_wb_data};
    else if (rsq_wb && rsq_out_dst == ins_pa) fwd_a = {1'b1, {W{1'b0}}, rsq_y};
    else if (log_wb && log_out_dst == ins_pa) fwd_a = {1'b1, {W{1'b0}}, log_y};
    else fwd_a = {(CW + 1) {1'b0}};

    if (cmul_wb && cmul_out_dst == ins_pb) fwd_b = {1'b1, cmul_y};
    else if (cadd_wb && cadd_out_dst == ins_pb) fwd_b = {1'b1, cadd_wb_data};
    else if (rsq_wb && rsq_out_dst == ins_pb) fwd_b = {1'b1, {W{1'b0}}, rsq_y};
    else if (log_wb && log_out_dst == ins_pb) fwd_b = {1'b1, {W{1'b0}}, log_y};
    else fwd_b = {(CW + 1) {1'b0}};
  end

  assign fwd_read_a = fwd_a[CW] ? fwd_a[CW-1:0] : bank_read_a[CW*ins_bank_a+:CW];
  assign fwd_read_b = fwd_b[CW] ? fwd_b[CW-1:0] : bank_read_b[CW*ins_bank_b+:CW];

  // complex product a b, or a conj(b), on four real multipliers
  wire [W-1:0] mul_rr;
  wire [W-1:0] mul_ii;
  wire [W-1:0] mul_ri;
  wire [W-1:0] mul_ir;

  ust_fp_mul_split u_mul_rr (
      .clk(clk),
      .a(mul_rr_a_s1),
      .a_cross(mul_rr_a_cross_s1),
      .b(mul_rr_b_s1),
      .b_cross(mul_rr_b_cross_s1),
      .y(mul_rr)
  );

  ust_fp_mul_split u_mul_ii (
      .clk(clk),
      .a(mul_ii_a_s1),
      .a_cross(mul_ii_a_cross_s1),
      .b(mul_ii_b_s1),
      .b_cross(mul_ii_b_cross_s1),
      .y(mul_ii)
  );

  ust_fp_mul_split u_mul_ri (
      .clk(clk),
      .a(mul_ri_a_s1),
      .a_cross(mul_ri_a_cross_s1),
      .b(mul_ri_b_s1),
      .b_cross(mul_ri_b_cross_s1),
      .y(mul_ri)
  );

  ust_fp_mul_split u_mul_ir (
      .clk(clk),
      .a(mul_ir_a_s1),
      .a_cross(mul_ir_a_cross_s1),
      .b(mul_ir_b_s1),
      .b_cross(mul_ir_b_cross_s1),
      .y(mul_ir)
  );

  ust_fp_add u_add_real (
      .clk(clk),
      .a  (mul_rr),
      .b  ({~mul_ii[W-1], mul_ii[W-2:0]}),
      .y  (cmul_y[W-1:0])
  );

  ust_fp_add u_add_imag (
      .clk(clk),
      .a  (mul_ri),
      .b  (mul_ir),
      .y  (cmul_y[CW-1:W])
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

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_state <= CO_WAIT;
      prog_pc <= {PC_W{1'b0}};
      prog_ctx <= {CTX_W{1'b0}};
      prog_valid <= {CTX{1'b0}};
      core_done <= 1'b0;
      core_numeric <= 1'b0;
      prog_begin <= 1'b0;
    end else begin
      core_done <= 1'b0;
      core_numeric <= cadd_wb && (cadd_fix || cadd_sat);
      case (prog_state)
        CO_WAIT: begin
          if (core_take) begin
            prog_state <= CO_RUN;
            prog_pc <= pc_start;
            prog_ctx <= first_ctx(core_group_valid);
            prog_valid <= core_group_valid;
          end else if (core_fin || core_begin) begin
            prog_state <= CO_RUN;
            prog_pc <= pc_start;
            prog_ctx <= {CTX_W{1'b0}};
            prog_valid <= {{(CTX - 1) {1'b0}}, 1'b1};
          end
          prog_begin <= core_begin && !core_take && !core_fin;
        end
        CO_RUN: begin
          if (pc_advance) begin
            prog_ctx <= ctx_first;
            prog_pc  <= pc_next;
          end else if (prog_step) begin
            prog_ctx <= ctx_next;
          end
          // the start section is not a group, so it finishes without a done pulse
          if (prog_finish) begin
            prog_state <= CO_WAIT;
            core_done  <= !prog_begin;
          end
        end
        default: prog_state <= CO_WAIT;
      endcase
    end
  end

  always @(posedge clk) begin
    if (core_take) begin
      prog_d2 <= core_group_d2;
      prog_layer0 <= core_group_layer0;
    end else if (core_fin || core_begin) begin
      prog_d2 <= {CTX{1'b0}};
    end
  end

  // scoreboard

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
      core_t_wr <= 1'b0;
      core_d_wr <= 1'b0;
      cmul_vld_pipe <= {UST_CMUL_LAT{1'b0}};
      cadd_vld_pipe <= {UST_ADD_LAT{1'b0}};
      rsq_vld_pipe <= {UST_RSQRT_LAT{1'b0}};
      log_vld_pipe <= {UST_LOG2_LAT{1'b0}};
    end else begin
      prog_pending <= pending_now | pending_set;
      cmul_vld_s1 <= prog_issue && ins_cmul;
      cadd_vld_s1 <= prog_issue && ins_cadd;
      rsq_vld_s1 <= prog_issue && ins_rsq;
      log_vld_s1 <= prog_issue && ins_log;
      core_t_wr <= prog_issue && ins_stt;
      core_d_wr <= prog_issue && ins_std;
      cmul_vld_pipe <= {cmul_vld_pipe[UST_CMUL_LAT-2:0], cmul_vld_s1};
      cadd_vld_pipe <= {cadd_vld_pipe[UST_ADD_LAT-2:0], cadd_vld_s1};
      rsq_vld_pipe <= {rsq_vld_pipe[UST_RSQRT_LAT-2:0], rsq_vld_s1};
      log_vld_pipe <= {log_vld_pipe[UST_LOG2_LAT-2:0], log_vld_s1};
    end
  end

  // Every multiplier and unit has operand registers of its own, zeroed while the instruction
  // is for another unit, so that synthesis does not merge them into one register whose fan-out
  // spans the first stages of all units. Each multiplier also takes a second copy of both
  // fractions for its cross partial products, so that a register bit feeds one partial product
  // rather than two. The copies hold equal values, and synthesis merges equal registers unless
  // they carry keep.
  wire [W-1:0] read_a_real = rf_read_a[W-1:0];
  wire [W-1:0] read_a_imag = rf_read_a[CW-1:W];
  wire [W-1:0] read_b_real = rf_read_b[W-1:0];
  wire [W-1:0] read_b_imag = {rf_read_b[CW-1] ^ ins_conj, rf_read_b[CW-2:W]};
  wire [W-1:0] read_ri_a = ins_cmul ? read_a_real : {W{1'b0}};
  wire [W-1:0] read_ri_b = ins_cmul ? read_b_imag : {W{1'b0}};
  wire [W-1:0] read_ir_a = ins_cmul ? read_a_imag : {W{1'b0}};
  wire [W-1:0] read_ir_b = ins_cmul ? read_b_real : {W{1'b0}};

  // operands and tags
  always @(posedge clk) begin
    mul_rr_a_s1 <= read_a_real;
    mul_rr_b_s1 <= read_b_real;
    mul_ii_a_s1 <= read_a_imag;
    mul_ii_b_s1 <= read_b_imag;
    mul_ri_a_s1 <= read_ri_a;
    mul_ri_b_s1 <= read_ri_b;
    mul_ir_a_s1 <= read_ir_a;
    mul_ir_b_s1 <= read_ir_b;
    mul_rr_a_cross_s1 <= read_a_real[FW-1:0];
    mul_rr_b_cross_s1 <= read_b_real[FW-1:0];
    mul_ii_a_cross_s1 <= read_a_imag[FW-1:0];
    mul_ii_b_cross_s1 <= read_b_imag[FW-1:0];
    mul_ri_a_cross_s1 <= read_ri_a[FW-1:0];
    mul_ri_b_cross_s1 <= read_ri_b[FW-1:0];
    mul_ir_a_cross_s1 <= read_ir_a[FW-1:0];
    mul_ir_b_cross_s1 <= read_ir_b[FW-1:0];
    cmul_dst_s1 <= ins_pd;
    cadd_a_s1 <= ins_cadd ? rf_read_a : {CW{1'b0}};
    cadd_b_s1 <= ins_cadd ? rf_read_b_signed : {CW{1'b0}};
    cadd_piv_s1 <= ins_piv;
    cadd_check_s1 <= (ins_dst == RG_R00) || ins_col[0];
    cadd_dst_s1 <= ins_pd;
    rsq_a_s1 <= ins_rsq ? rf_read_a[W-1:0] : {W{1'b0}};
    rsq_dst_s1 <= ins_pd;
    log_a_s1 <= ins_log ? rf_read_a[W-1:0] : {W{1'b0}};
    log_dst_s1 <= ins_pd;
    core_t_addr <= {ins_layer0 + {{(LAYER_W - 1) {1'b0}}, ins_slot}, ins_col};
    core_t_data <= ins_stt ? rf_read_a : {CW{1'b0}};
    core_d_addr <= ins_layer0 + {{(LAYER_W - 1) {1'b0}}, ins_slot};
    core_d_data <= ins_std ? {rf_read_b, rf_read_a} : {D_W{1'b0}};

    cmul_dst_pipe <= {cmul_dst_pipe[PHYS_W*(UST_CMUL_LAT-1)-1:0], cmul_dst_s1};
    cadd_piv_pipe <= {cadd_piv_pipe[UST_ADD_LAT-2:0], cadd_piv_s1};
    cadd_check_pipe <= {cadd_check_pipe[UST_ADD_LAT-2:0], cadd_check_s1};
    cadd_dst_pipe <= {cadd_dst_pipe[PHYS_W*(UST_ADD_LAT-1)-1:0], cadd_dst_s1};
    rsq_dst_pipe <= {rsq_dst_pipe[PHYS_W*(UST_RSQRT_LAT-1)-1:0], rsq_dst_s1};
    log_dst_pipe <= {log_dst_pipe[PHYS_W*(UST_LOG2_LAT-1)-1:0], log_dst_s1};
  end

  // register file banks, one per user of the group, shared registers in bank 0
  genvar bank;

  generate
    for (bank = 0; bank < CTX; bank = bank + 1) begin : g_bank
      reg [CW-1:0] bank_rf[0:RF_REGS-1];
      wire [W-1:0] take_sigma = core_group_sigma2[W*bank+:W];
      wire [W-1:0] take_alpha = core_group_alpha[W*bank+:W];

      // alpha_k 4^-a_k for the weight's root, exponent 125 when odd and 126 when even, so that
      // no product with its root exceeds the other factor. The read ports restore 2^a_k.
      wire [W-1:0] take_alpha_reduced = {
        2'b00, {(UST_EXP_W - 3) {1'b1}}, ~take_alpha[FW], take_alpha[FW], take_alpha[FW-1:0]
      };
      integer reg_idx;

      always @(posedge clk) begin
        if (core_take) begin
          for (reg_idx = 0; reg_idx < R_REGS; reg_idx = reg_idx + 1) begin
            bank_rf[reg_idx] <= core_group_r[CW*(R_REGS*bank+reg_idx)+:CW];
          end
          for (reg_idx = 0; reg_idx < R_REGS; reg_idx = reg_idx + 1) begin
            bank_rf[ODD_MAP[RF_ADDR_W*reg_idx+:RF_ADDR_W]] <=
                core_group_o[CW*(R_REGS*bank+reg_idx)+:CW];
          end
          for (reg_idx = 0; reg_idx < X_REGS; reg_idx = reg_idx + 1) begin
            bank_rf[IX_X00+reg_idx] <= core_group_x[CW*(X_REGS*bank+reg_idx)+:CW];
          end
          bank_rf[RG_SIG]   <= {{W{1'b0}}, take_sigma};
          bank_rf[RG_ALPHA] <= {{W{1'b0}}, take_alpha};
          bank_rf[RG_SQA]   <= {{W{1'b0}}, take_alpha_reduced};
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

        if (bank == 0 && core_clear) begin
          bank_rf[RG_WSR] <= {CW{1'b0}};
          bank_rf[RG_THR] <= {{W{1'b0}}, core_thr};
        end
        if (bank == 0 && core_fin) begin
          bank_rf[RG_WSRB] <= {{W{1'b0}}, core_wsrb};
        end
        if (bank == 0 && core_save) begin
          bank_rf[RG_WSRP] <= bank_rf[RG_WSR];
        end
      end

      assign bank_read_a[CW*bank+:CW] = bank_rf[ins_sa];
      assign bank_read_b[CW*bank+:CW] = bank_rf[ins_sb];
      assign bank_sigma[CW*bank+:CW]  = bank_rf[RG_SIG];

      if (bank == 0) begin : g_shared
        assign core_wsr = bank_rf[RG_WSR][W-1:0];
        assign core_thr_set = (bank_rf[RG_THR][W-2:UST_WIDE_FRAC_W] != {UST_EXP_W{1'b0}});
        assign core_guard = bank_rf[RG_GUARDV][W-1:0];
        assign core_lim = bank_rf[RG_LIM][W-1:0];
      end
    end
  endgenerate

endmodule
