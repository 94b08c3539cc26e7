module ust_chol (
    clk,
    rst_n,
    ctl_job_l,
    ctl_layer_user,
    ctl_user_layer0,
    pwr_chol_start,
    pwr_chol_slot,
    pwr_chol_mu,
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
    chol_dnorm,
    pwr_x_slot,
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
    mac_x_req,
    mac_x_row,
    mac_x_col,
    chol_x_data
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
  localparam D_W = 2 * UST_CWIDE_W;
  localparam ENGINES = 3;
  localparam ENG_W = 2;
  localparam UNITS = (UST_L_MAX > 8) ? 2 : 1;
  localparam SUM_DEPTH = UST_FMS_LAT;
  localparam LOAD_GAP = UST_CMUL_LAT - UST_RD_LAT;
  localparam GATHER_W = 2;
  localparam [GATHER_W-1:0] LOAD_GATHER = 2;

  input clk;
  input rst_n;
  // L is at most 16, so the top bits of the job fields go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input [UST_DIM_W-1:0] ctl_job_l;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input pwr_chol_start;
  input [UST_SLOT_W-1:0] pwr_chol_slot;
  input [UST_WIDE_W-1:0] pwr_chol_mu;
  output chol_ready;
  output chol_done;
  output [UST_SLOT_W-1:0] chol_done_slot;
  output [UST_XWIDE_W-1:0] chol_ynorm;
  output [UST_XWIDE_W-1:0] chol_xnorm;
  output chol_infeasible;
  output chol_pivot_fail;
  output [UST_WIDE_W-1:0] chol_min_diag;
  output [UST_XWIDE_W-1:0] chol_trace;
  output [UST_WIDE_W-1:0] chol_max_diag;
  output [UST_XWIDE_W-1:0] chol_dnorm;
  input [UST_SLOT_W-1:0] pwr_x_slot;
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
  input mac_x_req;
  input [UST_LAYER_W-1:0] mac_x_row;
  input [UST_LAYER_W-1:0] mac_x_col;
  output [UST_CWIDE_W-1:0] chol_x_data;

  genvar engine;
  integer stage;
  integer scan;

  function [ENG_W-1:0] next_engine;
    input [ENG_W-1:0] current;
    begin
      next_engine = (current == ENGINES - 1) ? {ENG_W{1'b0}} : current + 1'b1;
    end
  endfunction

  // First member of a set in turn from start, one-hot. Written flat for three
  // probes, because the two picks of a cycle sit in the grant loop.
  function [ENGINES-1:0] first_from;
    input [ENGINES-1:0] set;
    input [ENG_W-1:0] start;
    begin
      case (start)
        2'd0: first_from = set[0] ? 3'b001 : (set[1] ? 3'b010 : (set[2] ? 3'b100 : 3'b000));
        2'd1: first_from = set[1] ? 3'b010 : (set[2] ? 3'b100 : (set[0] ? 3'b001 : 3'b000));
        2'd2: first_from = set[2] ? 3'b100 : (set[0] ? 3'b001 : (set[1] ? 3'b010 : 3'b000));
        default: first_from = set[0] ? 3'b001 : (set[1] ? 3'b010 : 3'b000);
      endcase
    end
  endfunction

  // urgent requesters first, each class in turn from start
  function [ENGINES-1:0] pick_mask;
    input [ENGINES-1:0] want;
    input [ENGINES-1:0] urgent;
    input [ENG_W-1:0] start;
    begin
      if ((want & urgent) != {ENGINES{1'b0}}) begin
        pick_mask = first_from(want & urgent, start);
      end else begin
        pick_mask = first_from(want, start);
      end
    end
  endfunction

  function [ENG_W:0] pick_code;
    input [ENGINES-1:0] mask;
    begin
      pick_code = mask[2] ? 3'b110 : (mask[1] ? 3'b101 : (mask[0] ? 3'b100 : 3'b000));
    end
  endfunction

  // per-probe fields by a two-bit probe number; the spare code gives zero
  function [UST_WIDE_W-1:0] pick_word;
    input [ENGINES*UST_WIDE_W-1:0] words;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_word = words[0*UST_WIDE_W+:UST_WIDE_W];
        2'd1: pick_word = words[1*UST_WIDE_W+:UST_WIDE_W];
        2'd2: pick_word = words[2*UST_WIDE_W+:UST_WIDE_W];
        default: pick_word = UST_WIDE_ZERO;
      endcase
    end
  endfunction

  function [UST_XWIDE_W-1:0] pick_xword;
    input [ENGINES*UST_XWIDE_W-1:0] words;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_xword = words[0*UST_XWIDE_W+:UST_XWIDE_W];
        2'd1: pick_xword = words[1*UST_XWIDE_W+:UST_XWIDE_W];
        2'd2: pick_xword = words[2*UST_XWIDE_W+:UST_XWIDE_W];
        default: pick_xword = {UST_XWIDE_W{1'b0}};
      endcase
    end
  endfunction

  function [UST_SLOT_W-1:0] pick_slot;
    input [ENGINES*UST_SLOT_W-1:0] slots;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_slot = slots[0*UST_SLOT_W+:UST_SLOT_W];
        2'd1: pick_slot = slots[1*UST_SLOT_W+:UST_SLOT_W];
        2'd2: pick_slot = slots[2*UST_SLOT_W+:UST_SLOT_W];
        default: pick_slot = {UST_SLOT_W{1'b0}};
      endcase
    end
  endfunction

  function pick_bit;
    input [ENGINES-1:0] bits;
    input [ENG_W-1:0] which;
    begin
      case (which)
        2'd0: pick_bit = bits[0];
        2'd1: pick_bit = bits[1];
        2'd2: pick_bit = bits[2];
        default: pick_bit = 1'b0;
      endcase
    end
  endfunction

  // probe contexts
  wire [ENGINES-1:0] chol_busy;
  wire [ENGINES-1:0] chol_finish;
  reg [UST_SLOT_W-1:0] chol_slot[0:ENGINES-1];
  reg [UST_WIDE_W-1:0] chol_mu[0:ENGINES-1];
  reg [IDX_W-1:0] chol_l[0:ENGINES-1];
  reg [ENG_W-1:0] chol_free;
  reg chol_free_any;

  always @(*) begin
    chol_free = {ENG_W{1'b0}};
    chol_free_any = 1'b0;
    for (scan = ENGINES - 1; scan >= 0; scan = scan - 1) begin
      if (!chol_busy[scan]) begin
        chol_free = scan[ENG_W-1:0];
        chol_free_any = 1'b1;
      end
    end
  end

  assign chol_ready = chol_free_any;
  wire chol_start = pwr_chol_start && chol_free_any;

  always @(posedge clk) begin
    if (chol_start) begin
      chol_slot[chol_free] <= pwr_chol_slot;
      chol_mu[chol_free]   <= pwr_chol_mu;
      chol_l[chol_free]    <= ctl_job_l[IDX_W-1:0];
    end
  end

  // first engine of a set
  function [ENG_W-1:0] first_engine;
    input [ENGINES-1:0] set;
    integer n;
    begin
      first_engine = {ENG_W{1'b0}};
      for (n = ENGINES - 1; n >= 0; n = n - 1) begin
        if (set[n]) begin
          first_engine = n[ENG_W-1:0];
        end
      end
    end
  endfunction

  // The probes of a round share B and D, so one load serves every probe
  // waiting with the same L. It waits LOAD_GATHER cycles after the first
  // start, or less once no engine is free, so the starts of a round that
  // come on successive cycles share it.
  reg [ENGINES-1:0] chol_ld_want;
  reg [GATHER_W-1:0] chol_ld_age;
  reg [ENGINES-1:0] chol_ld_pick;
  wire chol_ld_active;
  wire chol_ld_slot_free;
  wire chol_ld_wanted = (chol_ld_want != {ENGINES{1'b0}});
  wire chol_ld_start = !chol_ld_active && chol_ld_wanted &&
      ((chol_ld_age == LOAD_GATHER) || !chol_free_any);
  wire chol_ld_issue;
  wire [IDX_W-1:0] chol_ld_next;
  wire [ENGINES-1:0] chol_ld_owner;
  wire chol_ld_arrive;
  wire [IDX_W-1:0] chol_ld_arrive_row;
  wire [ENGINES-1:0] chol_ld_arrive_owner;
  wire [UST_WIDE_W-1:0] chol_ld_bdiag;
  wire chol_ld_valid;
  wire [ENGINES-1:0] chol_ld_valid_owner;
  wire [IDX_W-1:0] chol_ld_row;
  wire [A_W-1:0] chol_ld_packed;
  wire chol_ld_absent;
  wire [ENGINES*UST_L_MAX-1:0] chol_a_busy;
  wire [IDX_W-1:0] chol_ld_rows = chol_l[first_engine(chol_ld_want)];
  reg [UST_L_MAX-1:0] chol_ld_busy;

  always @(*) begin
    chol_ld_busy = {UST_L_MAX{1'b0}};
    for (scan = 0; scan < ENGINES; scan = scan + 1) begin
      chol_ld_pick[scan] = chol_ld_want[scan] && (chol_l[scan] == chol_ld_rows);
      if (chol_ld_owner[scan]) begin
        chol_ld_busy = chol_ld_busy | chol_a_busy[scan*UST_L_MAX+:UST_L_MAX];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_ld_want <= {ENGINES{1'b0}};
      chol_ld_age  <= {GATHER_W{1'b0}};
    end else begin
      for (scan = 0; scan < ENGINES; scan = scan + 1) begin
        if (chol_start && chol_free == scan[ENG_W-1:0]) begin
          chol_ld_want[scan] <= 1'b1;
        end else if (chol_ld_start && chol_ld_pick[scan]) begin
          chol_ld_want[scan] <= 1'b0;
        end
      end
      if (!chol_ld_wanted || chol_ld_start) begin
        chol_ld_age <= {GATHER_W{1'b0}};
      end else if (chol_ld_age != LOAD_GATHER) begin
        chol_ld_age <= chol_ld_age + 1'b1;
      end
    end
  end

  ust_chol_load u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_start        (chol_ld_start),
      .load_owner_in     (chol_ld_pick),
      .load_rows         (chol_ld_rows),
      .load_pack_rows    (chol_l[first_engine(chol_ld_arrive_owner)]),
      .load_busy         (chol_ld_busy),
      .load_slot_free    (chol_ld_slot_free),
      .load_active       (chol_ld_active),
      .ctl_layer_user    (ctl_layer_user),
      .ctl_user_layer0   (ctl_user_layer0),
      .chol_mem_req      (chol_mem_req),
      .chol_mem_region   (chol_mem_region),
      .chol_mem_buf      (chol_mem_buf),
      .chol_mem_col      (chol_mem_col),
      .chol_mem_major    (chol_mem_major),
      .chol_mem_minor    (chol_mem_minor),
      .mem_chol_mem_rdata(mem_chol_mem_rdata),
      .chol_d_req        (chol_d_req),
      .chol_d_row        (chol_d_row),
      .user_d_data       (user_d_data),
      .load_issue        (chol_ld_issue),
      .load_next         (chol_ld_next),
      .load_owner        (chol_ld_owner),
      .load_arrive       (chol_ld_arrive),
      .load_arrive_row   (chol_ld_arrive_row),
      .load_arrive_owner (chol_ld_arrive_owner),
      .load_bdiag        (chol_ld_bdiag),
      .load_valid        (chol_ld_valid),
      .load_valid_owner  (chol_ld_valid_owner),
      .load_row          (chol_ld_row),
      .load_packed       (chol_ld_packed),
      .load_absent       (chol_ld_absent)
  );

  // row operation requests
  wire [ENGINES-1:0] chol_op_req;
  wire [ENGINES-1:0] chol_op_urgent;
  // the small build has one unit and no use for the first-op marks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENGINES-1:0] chol_op_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENGINES-1:0] chol_op_conj;
  wire [ENGINES*A_W-1:0] chol_op_vec;
  wire [ENGINES*UST_CWIDE_W-1:0] chol_op_mult;
  wire [ENGINES*UST_CWIDE_W-1:0] chol_op_cross;
  wire [ENGINES*LANES-1:0] chol_op_keep;
  wire [ENGINES-1:0] chol_op_par;
  wire [ENGINES*2*UST_XWIDE_W-1:0] chol_scale_next;
  wire [ENGINES*A_W-1:0] chol_sum_old;

  // A GRAM row reaches the adder of unit 0, and the result paths of its
  // probes, LOAD_GAP cycles sooner than an op granted in the same cycle. It
  // may go out only if none of them took an op LOAD_GAP cycles before. While a
  // load runs, unit 0 and the loading probes take no ops, which clears that
  // history.
  reg [ENG_W-1:0] chol_rr;
  wire [ENGINES-1:0] chol_ld_block = chol_ld_active ? chol_ld_owner : {ENGINES{1'b0}};
  wire [ENGINES-1:0] chol_op_want = chol_op_req & ~chol_ld_block;
  wire [ENGINES-1:0] chol_pick0_mask = pick_mask(chol_op_want, chol_op_urgent, chol_rr);
  wire [ENG_W:0] chol_pick0 = pick_code(chol_pick0_mask);
  wire chol_grant0 = chol_pick0[ENG_W] && !chol_ld_active;
  wire [ENGINES-1:0] chol_grant0_mask = chol_ld_active ? {ENGINES{1'b0}} : chol_pick0_mask;
  // the small build has one unit and leaves the second pick unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENG_W:0] chol_pick1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chol_grant1;
  wire [ENGINES-1:0] chol_grant1_mask;

  generate
    if (UNITS > 1) begin : g_second
      // the first op of a step takes unit 0, whose output alone feeds a fresh row
      assign chol_grant1_mask = pick_mask(
          chol_op_want & ~chol_grant0_mask & ~chol_op_first, chol_op_urgent, chol_rr
      );
      assign chol_pick1 = pick_code(chol_grant1_mask);
      assign chol_grant1 = chol_pick1[ENG_W];
    end else begin : g_single
      assign chol_pick1 = {(ENG_W + 1) {1'b0}};
      assign chol_grant1 = 1'b0;
      assign chol_grant1_mask = {ENGINES{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_rr <= {ENG_W{1'b0}};
    end else if (chol_grant0) begin
      chol_rr <= next_engine(chol_pick0[ENG_W-1:0]);
    end
  end

  // grant history for the load
  reg [ LOAD_GAP:1] chol_unit0_hist;
  reg [ENGINES-1:0] chol_grant_hist [1:LOAD_GAP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_unit0_hist <= {LOAD_GAP{1'b0}};
      for (stage = 1; stage <= LOAD_GAP; stage = stage + 1) begin
        chol_grant_hist[stage] <= {ENGINES{1'b0}};
      end
    end else begin
      chol_unit0_hist <= {chol_unit0_hist[LOAD_GAP-1:1], chol_grant0};
      chol_grant_hist[1] <= chol_grant0_mask | chol_grant1_mask;
      for (stage = 2; stage <= LOAD_GAP; stage = stage + 1) begin
        chol_grant_hist[stage] <= chol_grant_hist[stage-1];
      end
    end
  end

  assign chol_ld_slot_free = !chol_unit0_hist[LOAD_GAP] &&
      ((chol_grant_hist[LOAD_GAP] & chol_ld_owner) == {ENGINES{1'b0}});

  // row operation units
  wire [1:0] chol_unit_grant = {chol_grant1, chol_grant0};
  wire [2*ENG_W-1:0] chol_unit_pick = {chol_pick1[ENG_W-1:0], chol_pick0[ENG_W-1:0]};
  // the same picks one-hot, probe 0 when none
  wire [2*ENGINES-1:0] chol_unit_hot = {
    (chol_grant1_mask == {ENGINES{1'b0}}) ? 3'b001 : chol_grant1_mask,
    (chol_pick0_mask == {ENGINES{1'b0}}) ? 3'b001 : chol_pick0_mask
  };
  wire [UNITS*A_W-1:0] chol_unit_sum;

  ust_chol_units u_units (
      .clk            (clk),
      .rst_n          (rst_n),
      .chol_unit_grant(chol_unit_grant),
      .chol_unit_pick (chol_unit_pick),
      .chol_unit_hot  (chol_unit_hot),
      .chol_op_vec    (chol_op_vec),
      .chol_op_mult   (chol_op_mult),
      .chol_op_cross  (chol_op_cross),
      .chol_op_conj   (chol_op_conj),
      .chol_op_keep   (chol_op_keep),
      .chol_op_par    (chol_op_par),
      .chol_scale_next(chol_scale_next),
      .chol_sum_old   (chol_sum_old),
      .chol_ld_packed (chol_ld_packed),
      .chol_unit_sum  (chol_unit_sum)
  );


  // Every probe of a load takes unit 0's row with its own B_ii + mu on the
  // diagonal lane, from an adder of its own. An absent layer keeps its 1.
  reg [SUM_DEPTH:1] chol_dg_v[0:ENGINES-1];
  reg [IDX_W-1:0] chol_dg_lane[1:SUM_DEPTH];
  wire [IDX_W-1:0] chol_ld_lane = chol_ld_row + 1'b1;
  reg [UST_CWIDE_W-1:0] chol_ld_diag_in;
  wire [ENGINES*A_W-1:0] chol_eng_sum0;
  wire [ENGINES*UST_WIDE_W-1:0] chol_eng_ld_diag;

  always @(*) begin
    chol_ld_diag_in = {UST_CWIDE_W{1'b0}};
    for (scan = 0; scan < LANES; scan = scan + 1) begin
      if (chol_ld_lane == scan[IDX_W-1:0]) begin
        chol_ld_diag_in = chol_ld_packed[scan*UST_CWIDE_W+:UST_CWIDE_W];
      end
    end
  end

  // The diagonal is registered before its adders, which makes up the adders'
  // one cycle short of the unit's tail and keeps the lane pick off them.
  reg [UST_CWIDE_W-1:0] chol_ld_diag_r;
  reg chol_ld_absent_r;

  always @(posedge clk) begin
    chol_ld_absent_r <= chol_ld_absent;
  end

  always @(posedge clk) begin
    chol_ld_diag_r  <= chol_ld_diag_in;
    chol_dg_lane[1] <= chol_ld_lane;
    for (stage = 2; stage <= SUM_DEPTH; stage = stage + 1) begin
      chol_dg_lane[stage] <= chol_dg_lane[stage-1];
    end
  end

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_diag
      wire [UST_CWIDE_W-1:0] diag_sum;
      reg [A_W-1:0] diag_row;
      integer lane;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chol_dg_v[engine] <= {SUM_DEPTH{1'b0}};
        end else begin
          chol_dg_v[engine] <= {
            chol_dg_v[engine][SUM_DEPTH-1:1], chol_ld_valid && chol_ld_valid_owner[engine]
          };
        end
      end

      ust_cadd u_diag (
          .clk(clk),
          .a  (chol_ld_diag_r),
          .b  ({UST_WIDE_ZERO, chol_ld_absent_r ? UST_WIDE_ZERO : chol_mu[engine]}),
          .y  (diag_sum)
      );

      always @(*) begin
        diag_row = chol_unit_sum[A_W-1:0];
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (chol_dg_v[engine][SUM_DEPTH] && (chol_dg_lane[SUM_DEPTH] == lane[IDX_W-1:0])) begin
            diag_row[lane*UST_CWIDE_W+:UST_CWIDE_W] = diag_sum;
          end
        end
      end

      assign chol_eng_sum0[engine*A_W+:A_W] = diag_row;
      assign chol_eng_ld_diag[engine*UST_WIDE_W+:UST_WIDE_W] = diag_sum[UST_WIDE_W-1:0];
    end
  endgenerate

  // probe engines
  wire [ENGINES-1:0] chol_a_rd_en;
  wire [ENGINES*ROW_ADDR_W-1:0] chol_a_rd_addr;
  wire [ENGINES*A_W-1:0] chol_a_rd_data;
  wire [ENGINES-1:0] chol_a_wr_en;
  wire [ENGINES*ROW_ADDR_W-1:0] chol_a_wr_addr;
  wire [ENGINES*A_W-1:0] chol_a_wr_data;
  wire [ENGINES-1:0] chol_x_rd_en;
  wire [ENGINES*ROW_ADDR_W-1:0] chol_x_rd_addr;
  wire [ENGINES*X_W-1:0] chol_x_rd_data;
  wire [ENGINES-1:0] chol_x_wr_en;
  wire [ENGINES*ROW_ADDR_W-1:0] chol_x_wr_addr;
  wire [ENGINES*X_W-1:0] chol_x_wr_data;
  wire [ENGINES*UST_XWIDE_W-1:0] chol_eng_ynorm;
  wire [ENGINES*UST_XWIDE_W-1:0] chol_eng_xnorm;
  wire [ENGINES-1:0] chol_eng_infeasible;
  wire [ENGINES-1:0] chol_eng_pivot_fail;
  wire [ENGINES*UST_WIDE_W-1:0] chol_eng_min_diag;
  wire [ENGINES*UST_XWIDE_W-1:0] chol_eng_trace;
  wire [ENGINES*UST_WIDE_W-1:0] chol_eng_max_diag;
  wire [ENGINES*UST_XWIDE_W-1:0] chol_eng_dnorm;
  reg [ENG_W-1:0] chol_retire_pick;
  wire chol_retire;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      localparam [ENG_W-1:0] ENGINE = engine;
      wire [UNITS*A_W-1:0] engine_sum;

      if (UNITS > 1) begin : g_sums
        assign engine_sum = {chol_unit_sum[UNITS*A_W-1:A_W], chol_eng_sum0[engine*A_W+:A_W]};
      end else begin : g_sum
        assign engine_sum = chol_eng_sum0[engine*A_W+:A_W];
      end

      ust_chol_engine u_engine (
          .clk              (clk),
          .rst_n            (rst_n),
          .eng_start        (chol_start && (chol_free == ENGINE)),
          .eng_rows         (ctl_job_l[IDX_W-1:0]),
          .eng_busy         (chol_busy[engine]),
          .eng_ld_issue     (chol_ld_issue && chol_ld_owner[engine]),
          .eng_ld_next      (chol_ld_next),
          .eng_ld_arrive    (chol_ld_arrive && chol_ld_arrive_owner[engine]),
          .eng_ld_arrive_row(chol_ld_arrive_row),
          .eng_ld_bdiag     (chol_ld_bdiag),
          .eng_ld_valid     (chol_ld_valid && chol_ld_valid_owner[engine]),
          .eng_ld_row       (chol_ld_row),
          .eng_ld_diag      (chol_eng_ld_diag[engine*UST_WIDE_W+:UST_WIDE_W]),
          .eng_d_data       (user_d_data),
          .eng_a_busy       (chol_a_busy[engine*UST_L_MAX+:UST_L_MAX]),
          .eng_op_req       (chol_op_req[engine]),
          .eng_op_urgent    (chol_op_urgent[engine]),
          .eng_op_first     (chol_op_first[engine]),
          .eng_op_conj      (chol_op_conj[engine]),
          .eng_op_vec       (chol_op_vec[engine*A_W+:A_W]),
          .eng_op_mult      (chol_op_mult[engine*UST_CWIDE_W+:UST_CWIDE_W]),
          .eng_op_cross     (chol_op_cross[engine*UST_CWIDE_W+:UST_CWIDE_W]),
          .eng_op_keep      (chol_op_keep[engine*LANES+:LANES]),
          .eng_op_par       (chol_op_par[engine]),
          .eng_scale_next   (chol_scale_next[engine*2*UST_XWIDE_W+:2*UST_XWIDE_W]),
          .eng_op_grant     (chol_grant0_mask[engine] || chol_grant1_mask[engine]),
          .eng_op_unit      (chol_grant1_mask[engine]),
          .eng_unit_sum     (engine_sum),
          .eng_unit_raw     (chol_unit_sum[A_W-1:0]),
          .eng_sum_old      (chol_sum_old[engine*A_W+:A_W]),
          .eng_a_rd_en      (chol_a_rd_en[engine]),
          .eng_a_rd_addr    (chol_a_rd_addr[engine*ROW_ADDR_W+:ROW_ADDR_W]),
          .eng_a_rd_data    (chol_a_rd_data[engine*A_W+:A_W]),
          .eng_a_wr_en      (chol_a_wr_en[engine]),
          .eng_a_wr_addr    (chol_a_wr_addr[engine*ROW_ADDR_W+:ROW_ADDR_W]),
          .eng_a_wr_data    (chol_a_wr_data[engine*A_W+:A_W]),
          .eng_x_rd_en      (chol_x_rd_en[engine]),
          .eng_x_rd_addr    (chol_x_rd_addr[engine*ROW_ADDR_W+:ROW_ADDR_W]),
          .eng_x_rd_data    (chol_x_rd_data[engine*X_W+:X_W]),
          .eng_x_wr_en      (chol_x_wr_en[engine]),
          .eng_x_wr_addr    (chol_x_wr_addr[engine*ROW_ADDR_W+:ROW_ADDR_W]),
          .eng_x_wr_data    (chol_x_wr_data[engine*X_W+:X_W]),
          .eng_finish       (chol_finish[engine]),
          .eng_retire       (chol_retire && (chol_retire_pick == ENGINE)),
          .eng_ynorm        (chol_eng_ynorm[engine*UST_XWIDE_W+:UST_XWIDE_W]),
          .eng_xnorm        (chol_eng_xnorm[engine*UST_XWIDE_W+:UST_XWIDE_W]),
          .eng_infeasible   (chol_eng_infeasible[engine]),
          .eng_pivot_fail   (chol_eng_pivot_fail[engine]),
          .eng_min_diag     (chol_eng_min_diag[engine*UST_WIDE_W+:UST_WIDE_W]),
          .eng_trace        (chol_eng_trace[engine*UST_XWIDE_W+:UST_XWIDE_W]),
          .eng_max_diag     (chol_eng_max_diag[engine*UST_WIDE_W+:UST_WIDE_W]),
          .eng_dnorm        (chol_eng_dnorm[engine*UST_XWIDE_W+:UST_XWIDE_W])
      );
    end
  endgenerate

  // slot storage
  wire [ENGINES*UST_SLOT_W-1:0] chol_slot_flat;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_slot_of
      assign chol_slot_flat[engine*UST_SLOT_W+:UST_SLOT_W] = chol_slot[engine];
    end
  endgenerate

  ust_chol_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_owner_busy(chol_busy),
      .slot_owner     (chol_slot_flat),
      .slot_a_wr_en   (chol_a_wr_en),
      .slot_a_wr_addr (chol_a_wr_addr),
      .slot_a_wr_data (chol_a_wr_data),
      .slot_a_rd_en   (chol_a_rd_en),
      .slot_a_rd_addr (chol_a_rd_addr),
      .slot_a_rd_data (chol_a_rd_data),
      .slot_x_wr_en   (chol_x_wr_en),
      .slot_x_wr_addr (chol_x_wr_addr),
      .slot_x_wr_data (chol_x_wr_data),
      .slot_x_rd_en   (chol_x_rd_en),
      .slot_x_rd_addr (chol_x_rd_addr),
      .slot_x_rd_data (chol_x_rd_data),
      .pwr_x_slot     (pwr_x_slot),
      .mac_x_req      (mac_x_req),
      .mac_x_row      (mac_x_row),
      .mac_x_col      (mac_x_col),
      .chol_x_data    (chol_x_data)
  );

  // completion, one probe a cycle
  always @(*) begin
    chol_retire_pick = {ENG_W{1'b0}};
    for (scan = ENGINES - 1; scan >= 0; scan = scan - 1) begin
      if (chol_finish[scan]) begin
        chol_retire_pick = scan[ENG_W-1:0];
      end
    end
  end

  // a done pulse is followed by a quiet cycle, so the results hold for two
  reg chol_done;
  reg [UST_SLOT_W-1:0] chol_done_slot;
  reg [UST_XWIDE_W-1:0] chol_ynorm;
  reg [UST_XWIDE_W-1:0] chol_xnorm;
  reg chol_infeasible;
  reg chol_pivot_fail;
  reg [UST_WIDE_W-1:0] chol_min_diag;
  reg [UST_XWIDE_W-1:0] chol_trace;
  reg [UST_WIDE_W-1:0] chol_max_diag;
  reg [UST_XWIDE_W-1:0] chol_dnorm;

  assign chol_retire = (chol_finish != {ENGINES{1'b0}}) && !chol_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chol_done <= 1'b0;
      chol_done_slot <= {UST_SLOT_W{1'b0}};
      chol_ynorm <= {UST_XWIDE_W{1'b0}};
      chol_xnorm <= {UST_XWIDE_W{1'b0}};
      chol_infeasible <= 1'b0;
      chol_pivot_fail <= 1'b0;
      chol_min_diag <= UST_WIDE_ZERO;
      chol_trace <= {UST_XWIDE_W{1'b0}};
      chol_max_diag <= UST_WIDE_ZERO;
      chol_dnorm <= {UST_XWIDE_W{1'b0}};
    end else begin
      chol_done <= chol_retire;
      if (chol_retire) begin
        chol_done_slot <= pick_slot(chol_slot_flat, chol_retire_pick);
        chol_ynorm <= pick_xword(chol_eng_ynorm, chol_retire_pick);
        chol_xnorm <= pick_xword(chol_eng_xnorm, chol_retire_pick);
        chol_infeasible <= pick_bit(chol_eng_infeasible, chol_retire_pick);
        chol_pivot_fail <= pick_bit(chol_eng_pivot_fail, chol_retire_pick);
        chol_min_diag <= pick_word(chol_eng_min_diag, chol_retire_pick);
        chol_trace <= pick_xword(chol_eng_trace, chol_retire_pick);
        chol_max_diag <= pick_word(chol_eng_max_diag, chol_retire_pick);
        chol_dnorm <= pick_xword(chol_eng_dnorm, chol_retire_pick);
      end
    end
  end

endmodule
