module ust_jrot (
    clk,
    rst_n,
    jctl_job_m,
    jseq_op_valid,
    jseq_op_bubble,
    jseq_op_side,
    jseq_op_slice,
    jseq_op_last,
    jseq_op_col,
    jseq_op_pair,
    jseq_op_mode,
    jseq_op_cp,
    jseq_op_cq,
    jseq_op_s,
    jmem_rd_data,
    jrot_mem_we,
    jrot_mem_addr,
    jrot_mem_data,
    jrot_gram_valid,
    jrot_gram_pair,
    jrot_gram_pad,
    jrot_gram_alpha,
    jrot_gram_beta,
    jrot_gram_gamma,
    jrot_norm_valid,
    jrot_norm_col,
    jrot_norm_alpha,
    jrot_norm_maxpart,
    jrot_vec_valid,
    jrot_vec_data,
    jrot_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  `include "ust_jcore.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = UST_JEV_LANES;
  localparam HALF_W = LANES * UST_CWIDE_W;
  localparam SLICE_W = UST_JEV_SLICE_W;
  localparam COL_W = UST_JEV_COL_W;
  localparam PAIR_W = UST_JEV_PAIR_W;
  localparam DIM_W = UST_JEV_DIM_W;
  localparam RD_LAT = UST_JEV_MEM_RD_LAT;
  localparam LANE_LAT = UST_JLANE_LAT;
  localparam PART_MAG_W = UST_WIDE_W - 1;
  localparam TAG_W = 2 + 1 + PAIR_W + 2 * COL_W;
  localparam MAX_DEPTH = 8;
  localparam MAX_PTR_W = 3;

  input clk;
  input rst_n;
  input [DIM_W-1:0] jctl_job_m;
  input jseq_op_valid;
  input jseq_op_bubble;
  input jseq_op_side;
  input jseq_op_slice;
  input jseq_op_last;
  input [COL_W-1:0] jseq_op_col;
  input [PAIR_W-1:0] jseq_op_pair;
  input [1:0] jseq_op_mode;
  input [UST_WIDE_W-1:0] jseq_op_cp;
  input [UST_WIDE_W-1:0] jseq_op_cq;
  input [UST_CWIDE_W-1:0] jseq_op_s;
  input [SLICE_W-1:0] jmem_rd_data;
  output reg jrot_mem_we;
  output reg [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  output reg [SLICE_W-1:0] jrot_mem_data;
  output reg jrot_gram_valid;
  output reg [PAIR_W-1:0] jrot_gram_pair;
  output reg jrot_gram_pad;
  output reg [UST_WIDE_W-1:0] jrot_gram_alpha;
  output reg [UST_WIDE_W-1:0] jrot_gram_beta;
  output reg [UST_CWIDE_W-1:0] jrot_gram_gamma;
  output reg jrot_norm_valid;
  output reg [COL_W-1:0] jrot_norm_col;
  output reg [UST_WIDE_W-1:0] jrot_norm_alpha;
  output reg [UST_WIDE_W-1:0] jrot_norm_maxpart;
  output reg jrot_vec_valid;
  output reg [SLICE_W-1:0] jrot_vec_data;
  output jrot_idle;

  // Job shape, registered: M is stable for the whole job, and its masks would otherwise sit in
  // front of every lane multiplier.
  reg [DIM_W-1:0] rot_m;
  reg [UST_JEV_SLICE-1:0] rot_keep[0:UST_JEV_SLICES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_m <= {DIM_W{1'b0}};
    end else begin
      rot_m <= jctl_job_m;
    end
  end

  genvar element;
  generate
    for (element = 0; element < UST_JEV_SLICE; element = element + 1) begin : g_keep
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rot_keep[0][element] <= 1'b0;
          rot_keep[1][element] <= 1'b0;
        end else begin
          rot_keep[0][element] <= (element < jctl_job_m);
          rot_keep[1][element] <= (element + UST_JEV_SLICE < jctl_job_m);
        end
      end
    end
  endgenerate

  wire [DIM_W-1:0] rot_pairs = (rot_m + 1'b1) >> 1;
  wire rot_odd = rot_m[0];
  wire rot_two = (rot_m > UST_JEV_SLICE);
  wire rot_multi = (rot_pairs > 1);
  wire [1:0] rot_slot_last = rot_pairs[1:0] - 2'd1;
  wire [1:0] rot_slot_extra = rot_pairs[1:0] + 2'd1;


  // operation context, aligned with the read data
  reg [RD_LAT-1:0] arr_valid_pipe;
  reg [RD_LAT-1:0] arr_bubble_pipe;
  reg [RD_LAT-1:0] arr_side_pipe;
  reg [RD_LAT-1:0] arr_slice_pipe;
  reg [RD_LAT-1:0] arr_last_pipe;
  reg [COL_W-1:0] arr_col_pipe[0:RD_LAT-1];
  reg [PAIR_W-1:0] arr_pair_pipe[0:RD_LAT-1];
  reg [1:0] arr_mode_pipe[0:RD_LAT-1];
  reg [UST_WIDE_W-1:0] arr_cp_pipe[0:RD_LAT-1];
  reg [UST_WIDE_W-1:0] arr_cq_pipe[0:RD_LAT-1];
  reg [UST_CWIDE_W-1:0] arr_s_pipe[0:RD_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      arr_valid_pipe <= {arr_valid_pipe[RD_LAT-2:0], jseq_op_valid};
    end
  end

  always @(posedge clk) begin
    arr_bubble_pipe <= {arr_bubble_pipe[RD_LAT-2:0], jseq_op_bubble};
    arr_side_pipe <= {arr_side_pipe[RD_LAT-2:0], jseq_op_side};
    arr_slice_pipe <= {arr_slice_pipe[RD_LAT-2:0], jseq_op_slice};
    arr_last_pipe <= {arr_last_pipe[RD_LAT-2:0], jseq_op_last};
    arr_col_pipe[0] <= jseq_op_col;
    arr_pair_pipe[0] <= jseq_op_pair;
    arr_mode_pipe[0] <= jseq_op_mode;
    arr_cp_pipe[0] <= jseq_op_cp;
    arr_cq_pipe[0] <= jseq_op_cq;
    arr_s_pipe[0] <= jseq_op_s;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      arr_col_pipe[stage]  <= arr_col_pipe[stage-1];
      arr_pair_pipe[stage] <= arr_pair_pipe[stage-1];
      arr_mode_pipe[stage] <= arr_mode_pipe[stage-1];
      arr_cp_pipe[stage]   <= arr_cp_pipe[stage-1];
      arr_cq_pipe[stage]   <= arr_cq_pipe[stage-1];
      arr_s_pipe[stage]    <= arr_s_pipe[stage-1];
    end
  end

  wire arr_valid = arr_valid_pipe[RD_LAT-1];
  wire arr_bubble = arr_bubble_pipe[RD_LAT-1];
  wire arr_side = arr_side_pipe[RD_LAT-1];
  wire arr_slice = arr_slice_pipe[RD_LAT-1];
  wire arr_last = arr_last_pipe[RD_LAT-1];
  wire [COL_W-1:0] arr_col = arr_col_pipe[RD_LAT-1];
  wire [PAIR_W-1:0] arr_pair = arr_pair_pipe[RD_LAT-1];
  wire [1:0] arr_mode = arr_mode_pipe[RD_LAT-1];
  wire [SLICE_W-1:0] arr_data = jmem_rd_data;

  // the p slice waits one cycle for its q slice
  reg [SLICE_W-1:0] p_slice;
  reg [COL_W-1:0] p_col;

  always @(posedge clk) begin
    if (arr_valid && !arr_side) begin
      p_slice <= arr_data;
      p_col   <= arr_col;
    end
  end

  // lane input, half 0 in the cycle of the q slice and half 1 in the next
  reg hi_valid;
  reg [HALF_W-1:0] hi_q;
  reg [UST_WIDE_W-1:0] hi_cp;
  reg [UST_WIDE_W-1:0] hi_cq;
  reg [UST_CWIDE_W-1:0] hi_s;
  reg hi_bubble;
  reg hi_slice;
  reg hi_last;
  reg [PAIR_W-1:0] hi_pair;
  reg [1:0] hi_mode;
  reg [COL_W-1:0] hi_colp;
  reg [COL_W-1:0] hi_colq;

  wire lo_valid = arr_valid && arr_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_valid <= 1'b0;
    end else begin
      hi_valid <= lo_valid;
    end
  end

  always @(posedge clk) begin
    if (lo_valid) begin
      hi_q <= arr_data[SLICE_W-1:HALF_W];
      hi_cp <= arr_cp_pipe[RD_LAT-1];
      hi_cq <= arr_cq_pipe[RD_LAT-1];
      hi_s <= arr_s_pipe[RD_LAT-1];
      hi_bubble <= arr_bubble;
      hi_slice <= arr_slice;
      hi_last <= arr_last;
      hi_pair <= arr_pair;
      hi_mode <= arr_mode;
      hi_colp <= p_col;
      hi_colq <= arr_col;
    end
  end

  wire [HALF_W-1:0] lane_p_in = hi_valid ? p_slice[SLICE_W-1:HALF_W] : p_slice[HALF_W-1:0];
  wire [HALF_W-1:0] lane_q_in = hi_valid ? hi_q : arr_data[HALF_W-1:0];
  wire [UST_WIDE_W-1:0] lane_cp_in = hi_valid ? hi_cp : arr_cp_pipe[RD_LAT-1];
  wire [UST_WIDE_W-1:0] lane_cq_in = hi_valid ? hi_cq : arr_cq_pipe[RD_LAT-1];
  wire [UST_CWIDE_W-1:0] lane_s_in = hi_valid ? hi_s : arr_s_pipe[RD_LAT-1];

  // lane context
  localparam CTX_W = 1 + 1 + 1 + 1 + PAIR_W + 2 + 2 * COL_W;
  wire lane_valid_in = lo_valid || hi_valid;
  wire [CTX_W-1:0] lane_ctx_in = hi_valid ?
      {hi_bubble, 1'b1, hi_slice, hi_last, hi_pair, hi_mode, hi_colp, hi_colq} :
      {arr_bubble, 1'b0, arr_slice, 1'b0, arr_pair, arr_mode, p_col, arr_col};

  // The lane inputs are registered per lane after the half select, so that neither the select
  // nor the broadcast of c and s sits in front of the multipliers. Each register copy drives one
  // multiplier, and keep stops synthesis from merging the copies.
  localparam LANE_PIPE = LANE_LAT + 1;

  reg [LANE_PIPE-1:0] lane_valid_pipe;
  reg [CTX_W-1:0] lane_ctx_pipe[0:LANE_PIPE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_pipe <= {LANE_PIPE{1'b0}};
    end else begin
      lane_valid_pipe <= {lane_valid_pipe[LANE_PIPE-2:0], lane_valid_in};
    end
  end

  always @(posedge clk) begin
    lane_ctx_pipe[0] <= lane_ctx_in;
    for (stage = 1; stage < LANE_PIPE; stage = stage + 1) begin
      lane_ctx_pipe[stage] <= lane_ctx_pipe[stage-1];
    end
  end

  // rotation lanes
  wire [HALF_W-1:0] lane_p_raw;
  wire [HALF_W-1:0] lane_q_raw;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      (* keep *)reg [UST_CWIDE_W-1:0] lane_p_cmul_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_p_cmul_cross_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_p_mul_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_q_cmul_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_q_cmul_cross_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_q_mul_s0;
      (* keep *)reg [ UST_WIDE_W-1:0] lane_cp_real_s0;
      (* keep *)reg [ UST_WIDE_W-1:0] lane_cp_imag_s0;
      (* keep *)reg [ UST_WIDE_W-1:0] lane_cq_real_s0;
      (* keep *)reg [ UST_WIDE_W-1:0] lane_cq_imag_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_s_sq_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_s_sq_cross_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_s_sp_s0;
      (* keep *)reg [UST_CWIDE_W-1:0] lane_s_sp_cross_s0;

      always @(posedge clk) begin
        lane_p_cmul_s0       <= lane_p_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_p_cmul_cross_s0 <= lane_p_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_p_mul_s0        <= lane_p_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_q_cmul_s0       <= lane_q_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_q_cmul_cross_s0 <= lane_q_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_q_mul_s0        <= lane_q_in[lane*UST_CWIDE_W+:UST_CWIDE_W];
        lane_cp_real_s0      <= lane_cp_in;
        lane_cp_imag_s0      <= lane_cp_in;
        lane_cq_real_s0      <= lane_cq_in;
        lane_cq_imag_s0      <= lane_cq_in;
        lane_s_sq_s0         <= lane_s_in;
        lane_s_sq_cross_s0   <= lane_s_in;
        lane_s_sp_s0         <= lane_s_in;
        lane_s_sp_cross_s0   <= lane_s_in;
      end

      ust_jrot_lane u_lane (
          .clk(clk),
          .lane_p_cmul(lane_p_cmul_s0),
          .lane_p_cmul_cross(lane_p_cmul_cross_s0),
          .lane_p_mul(lane_p_mul_s0),
          .lane_q_cmul(lane_q_cmul_s0),
          .lane_q_cmul_cross(lane_q_cmul_cross_s0),
          .lane_q_mul(lane_q_mul_s0),
          .lane_cp_real(lane_cp_real_s0),
          .lane_cp_imag(lane_cp_imag_s0),
          .lane_cq_real(lane_cq_real_s0),
          .lane_cq_imag(lane_cq_imag_s0),
          .lane_s_sq(lane_s_sq_s0),
          .lane_s_sq_cross(lane_s_sq_cross_s0),
          .lane_s_sp(lane_s_sp_s0),
          .lane_s_sp_cross(lane_s_sp_cross_s0),
          .lane_p_out(lane_p_raw[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .lane_q_out(lane_q_raw[lane*UST_CWIDE_W+:UST_CWIDE_W])
      );
    end
  endgenerate

  // lane output
  wire out_valid = lane_valid_pipe[LANE_PIPE-1];
  wire out_bubble;
  wire out_half;
  wire out_slice;
  wire out_last;
  wire [PAIR_W-1:0] out_pair;
  wire [1:0] out_mode;
  wire [COL_W-1:0] out_colp;
  wire [COL_W-1:0] out_colq;
  assign {out_bubble, out_half, out_slice, out_last, out_pair, out_mode, out_colp, out_colq} =
      lane_ctx_pipe[LANE_PIPE-1];

  wire out_work = out_valid && !out_bubble;
  wire out_sweep = out_work && (out_mode == UST_JMODE_SWEEP);
  wire out_scale = out_work && (out_mode == UST_JMODE_SCALE);
  wire [UST_JEV_SLICE-1:0] out_keep = rot_keep[out_slice];
  wire [HALF_W-1:0] out_half_keep_x;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_half_keep
      assign out_half_keep_x[lane*UST_CWIDE_W+:UST_CWIDE_W] = {UST_CWIDE_W{
          out_half ? out_keep[LANES+lane] : out_keep[lane]}};
    end
  endgenerate

  // Elements at or above M leave the lanes as zero. The mask is applied here rather than at the
  // lane input, where its select would sit in front of every multiplier.
  wire [HALF_W-1:0] lane_p_out = lane_p_raw & out_half_keep_x;
  wire [HALF_W-1:0] lane_q_out = lane_q_raw & out_half_keep_x;

  // write back, p in the cycle of half 1 and q in the next
  reg [HALF_W-1:0] wb_p_lo;
  reg [HALF_W-1:0] wb_q_lo;
  reg wb_q_pending;
  reg [UST_JEV_MADDR_W-1:0] wb_q_addr;
  reg [SLICE_W-1:0] wb_q_data;

  always @(posedge clk) begin
    if ((out_sweep || out_scale) && !out_half) begin
      wb_p_lo <= lane_p_out;
      wb_q_lo <= lane_q_out;
    end
    if (out_sweep && out_half) begin
      wb_q_addr <= {out_colq, out_slice};
      wb_q_data <= {lane_q_out, wb_q_lo};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_q_pending <= 1'b0;
      jrot_mem_we <= 1'b0;
      jrot_vec_valid <= 1'b0;
    end else begin
      wb_q_pending <= out_sweep && out_half;
      jrot_mem_we <= (out_sweep && out_half) || wb_q_pending;
      jrot_vec_valid <= out_scale && out_half;
    end
  end

  always @(posedge clk) begin
    if (out_sweep && out_half) begin
      jrot_mem_addr <= {out_colp, out_slice};
      jrot_mem_data <= {lane_p_out, wb_p_lo};
    end else if (wb_q_pending) begin
      jrot_mem_addr <= wb_q_addr;
      jrot_mem_data <= wb_q_data;
    end
    if (out_scale && out_half) begin
      jrot_vec_data <= {lane_p_out, wb_p_lo};
    end
  end

  // held columns, each waiting for its partner of the next step; flops, word {slot, slice, half}
  localparam HELD_WORDS = 4 * UST_JHELD_SLOTS;

  wire [HALF_W-1:0] held_word[0:HELD_WORDS-1];
  reg [COL_W-1:0] held_col[0:UST_JHELD_SLOTS-1];

  wire held_use = out_sweep && rot_multi;
  wire held_first = (out_pair == {PAIR_W{1'b0}});
  wire [1:0] held_wr_slot = held_first ? 2'd0 :
      (out_pair == rot_pairs[PAIR_W-1:0] - 1'b1) ? rot_slot_extra : out_pair[1:0] + 2'd1;
  wire [1:0] held_rd_slot = out_bubble ? rot_slot_last : out_pair[1:0] - 2'd1;

  genvar word;
  generate
    for (word = 0; word < HELD_WORDS; word = word + 1) begin : g_held
      localparam [3:0] WORD_INDEX = word;
      wire word_here = held_use && (out_slice == WORD_INDEX[1]) && (out_half == WORD_INDEX[0]);
      wire word_p = word_here && (held_wr_slot == WORD_INDEX[3:2]);
      wire word_q = word_here && held_first && (WORD_INDEX[3:2] == 2'd1);
      reg [HALF_W-1:0] word_data;

      always @(posedge clk) begin
        if (word_q) begin
          word_data <= lane_q_out;
        end else if (word_p) begin
          word_data <= lane_p_out;
        end
      end

      assign held_word[word] = word_data;
    end
  endgenerate

  always @(posedge clk) begin
    if (held_use) begin
      held_col[held_wr_slot] <= out_colp;
      if (held_first) begin
        held_col[1] <= out_colq;
      end
    end
  end

  // Gram operands
  wire gram_direct = (out_mode != UST_JMODE_SWEEP) || !rot_multi;
  wire gram_take = out_valid && (out_mode != UST_JMODE_SCALE) &&
      (gram_direct ? !out_bubble : (out_bubble || out_pair != {PAIR_W{1'b0}}));
  wire [HALF_W-1:0] gram_x = gram_direct ? lane_p_out : held_word[{held_rd_slot, out_slice, out_half}];
  wire [HALF_W-1:0] gram_y = gram_direct ? lane_q_out :
      out_bubble ? held_word[{rot_slot_extra, out_slice, out_half}] : lane_q_out;
  wire [PAIR_W-1:0] gram_pair = gram_direct ? out_pair :
      out_bubble ? rot_pairs[PAIR_W-1:0] - 1'b1 : out_pair - 1'b1;
  wire [COL_W-1:0] gram_colx = gram_direct ? out_colp : held_col[held_rd_slot];
  wire [COL_W-1:0] gram_coly = gram_direct ? out_colq :
      out_bubble ? held_col[rot_slot_extra] : out_colq;
  wire gram_pad = rot_odd && ({1'b0, gram_colx} == rot_m || {1'b0, gram_coly} == rot_m);

  reg g_valid;
  reg g_half;
  reg g_slice;
  reg g_last;
  // the largest-part search reads the magnitudes only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HALF_W-1:0] g_x;
  reg [HALF_W-1:0] g_y;
  /* verilator lint_on UNUSEDSIGNAL */
  reg g_norm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid <= 1'b0;
    end else begin
      g_valid <= gram_take;
    end
  end

  always @(posedge clk) begin
    if (gram_take) begin
      g_half <= out_half;
      g_slice <= out_slice;
      g_last <= out_last;
      g_x <= gram_x & out_half_keep_x;
      g_y <= gram_y & out_half_keep_x;
      g_norm <= (out_mode == UST_JMODE_NORM);
    end
  end

  wire gram_out_valid;
  wire [UST_WIDE_W-1:0] gram_out_alpha;
  wire [UST_WIDE_W-1:0] gram_out_beta;
  wire [UST_CWIDE_W-1:0] gram_out_gamma;
  wire [TAG_W-1:0] gram_out_tag;
  wire gram_busy;

  ust_jrot_gram #(
      .TAG_W(TAG_W)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .gram_in_valid(gram_take),
      .gram_in_half(out_half),
      .gram_in_slice(out_slice),
      .gram_in_last(out_last),
      .gram_in_two(rot_two),
      .gram_in_x(gram_x & out_half_keep_x),
      .gram_in_y(gram_y & out_half_keep_x),
      .gram_in_tag({out_mode, gram_pad, gram_pair, gram_colx, gram_coly}),
      .gram_out_valid(gram_out_valid),
      .gram_out_alpha(gram_out_alpha),
      .gram_out_beta(gram_out_beta),
      .gram_out_gamma(gram_out_gamma),
      .gram_out_tag(gram_out_tag),
      .gram_busy(gram_busy)
  );

  // Largest part of each column of the norm pass: a tree of compares, one level a stage,
  // then a running maximum over the halves of the column. A compare and its select take about
  // half the clock at the slow corner, so a stage holds one level only. The tree registers load
  // in every cycle and are read only under their valid bits, so that no enable fans out to them.
  localparam PARTS = 2 * LANES;
  localparam TREE_LAT = 4;

  function [PART_MAG_W-1:0] max_two;
    input [PART_MAG_W-1:0] a;
    input [PART_MAG_W-1:0] b;
    begin
      max_two = (a > b) ? a : b;
    end
  endfunction

  reg mid_valid;
  reg mid_first;
  reg mid_last;
  reg [PARTS/2*PART_MAG_W-1:0] mid_x;
  reg [PARTS/2*PART_MAG_W-1:0] mid_y;
  reg [PARTS/4*PART_MAG_W-1:0] tree8_x;
  reg [PARTS/4*PART_MAG_W-1:0] tree8_y;
  reg [PARTS/8*PART_MAG_W-1:0] tree4_x;
  reg [PARTS/8*PART_MAG_W-1:0] tree4_y;
  reg [PARTS/16*PART_MAG_W-1:0] tree2_x;
  reg [PARTS/16*PART_MAG_W-1:0] tree2_y;
  reg [TREE_LAT-1:0] tree_valid_pipe;
  reg [TREE_LAT-1:0] tree_first_pipe;
  reg [TREE_LAT-1:0] tree_last_pipe;
  reg [PART_MAG_W-1:0] mx_half_x;
  reg [PART_MAG_W-1:0] mx_half_y;
  reg [PART_MAG_W-1:0] mx_acc_x;
  reg [PART_MAG_W-1:0] mx_acc_y;
  reg [2*PART_MAG_W-1:0] mx_fifo[0:MAX_DEPTH-1];
  reg [MAX_PTR_W:0] mx_wr_ptr;
  reg [MAX_PTR_W:0] mx_rd_ptr;

  wire mx_valid = tree_valid_pipe[TREE_LAT-1];
  wire mx_first = tree_first_pipe[TREE_LAT-1];
  wire mx_last = tree_last_pipe[TREE_LAT-1];
  wire [PART_MAG_W-1:0] mx_next_x = (mx_first || mx_half_x > mx_acc_x) ? mx_half_x : mx_acc_x;
  wire [PART_MAG_W-1:0] mx_next_y = (mx_first || mx_half_y > mx_acc_y) ? mx_half_y : mx_acc_y;
  wire out_norm = gram_out_valid && (gram_out_tag[TAG_W-1-:2] == UST_JMODE_NORM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
      tree_valid_pipe <= {TREE_LAT{1'b0}};
      mx_wr_ptr <= {(MAX_PTR_W + 1) {1'b0}};
      mx_rd_ptr <= {(MAX_PTR_W + 1) {1'b0}};
    end else begin
      mid_valid <= g_valid && g_norm;
      tree_valid_pipe <= {tree_valid_pipe[TREE_LAT-2:0], mid_valid};
      if (mx_valid && mx_last) begin
        mx_wr_ptr <= mx_wr_ptr + 1'b1;
      end
      if (out_norm) begin
        mx_rd_ptr <= mx_rd_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    mid_first <= !g_half && !g_slice;
    mid_last <= g_last;
    tree_first_pipe <= {tree_first_pipe[TREE_LAT-2:0], mid_first};
    tree_last_pipe <= {tree_last_pipe[TREE_LAT-2:0], mid_last};
  end

  // 32 parts, then 16, 8, 4 and 2
  genvar part;
  generate
    for (part = 0; part < PARTS / 2; part = part + 1) begin : g_mid
      always @(posedge clk) begin
        mid_x[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            g_x[2*part*UST_WIDE_W+:PART_MAG_W], g_x[(2*part+1)*UST_WIDE_W+:PART_MAG_W]
        );
        mid_y[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            g_y[2*part*UST_WIDE_W+:PART_MAG_W], g_y[(2*part+1)*UST_WIDE_W+:PART_MAG_W]
        );
      end
    end

    for (part = 0; part < PARTS / 4; part = part + 1) begin : g_tree8
      always @(posedge clk) begin
        tree8_x[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            mid_x[2*part*PART_MAG_W+:PART_MAG_W], mid_x[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
        tree8_y[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            mid_y[2*part*PART_MAG_W+:PART_MAG_W], mid_y[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
      end
    end

    for (part = 0; part < PARTS / 8; part = part + 1) begin : g_tree4
      always @(posedge clk) begin
        tree4_x[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            tree8_x[2*part*PART_MAG_W+:PART_MAG_W], tree8_x[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
        tree4_y[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            tree8_y[2*part*PART_MAG_W+:PART_MAG_W], tree8_y[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
      end
    end

    for (part = 0; part < PARTS / 16; part = part + 1) begin : g_tree2
      always @(posedge clk) begin
        tree2_x[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            tree4_x[2*part*PART_MAG_W+:PART_MAG_W], tree4_x[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
        tree2_y[part*PART_MAG_W+:PART_MAG_W] <= max_two(
            tree4_y[2*part*PART_MAG_W+:PART_MAG_W], tree4_y[(2*part+1)*PART_MAG_W+:PART_MAG_W]
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    mx_half_x <= max_two(tree2_x[0+:PART_MAG_W], tree2_x[PART_MAG_W+:PART_MAG_W]);
    mx_half_y <= max_two(tree2_y[0+:PART_MAG_W], tree2_y[PART_MAG_W+:PART_MAG_W]);
    if (mx_valid) begin
      mx_acc_x <= mx_next_x;
      mx_acc_y <= mx_next_y;
      if (mx_last) begin
        mx_fifo[mx_wr_ptr[MAX_PTR_W-1:0]] <= {mx_next_y, mx_next_x};
      end
    end
  end

  wire [2*PART_MAG_W-1:0] mx_head = mx_fifo[mx_rd_ptr[MAX_PTR_W-1:0]];

  // requests to the rotation unit, and the norms of two columns on consecutive cycles
  wire [COL_W-1:0] out_tag_colx = gram_out_tag[2*COL_W-1:COL_W];
  wire [COL_W-1:0] out_tag_coly = gram_out_tag[COL_W-1:0];
  reg norm_y_pending;
  reg [COL_W-1:0] norm_y_col;
  reg [UST_WIDE_W-1:0] norm_y_alpha;
  reg [PART_MAG_W-1:0] norm_y_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jrot_gram_valid <= 1'b0;
      jrot_norm_valid <= 1'b0;
      norm_y_pending  <= 1'b0;
    end else begin
      jrot_gram_valid <= gram_out_valid && !out_norm;
      jrot_norm_valid <= out_norm || norm_y_pending;
      norm_y_pending  <= out_norm && ({1'b0, out_tag_coly} < rot_m);
    end
  end

  always @(posedge clk) begin
    if (gram_out_valid && !out_norm) begin
      jrot_gram_pair  <= gram_out_tag[2*COL_W+PAIR_W-1:2*COL_W];
      jrot_gram_pad   <= gram_out_tag[2*COL_W+PAIR_W];
      jrot_gram_alpha <= gram_out_alpha;
      jrot_gram_beta  <= gram_out_beta;
      jrot_gram_gamma <= gram_out_gamma;
    end
    if (out_norm) begin
      jrot_norm_col <= out_tag_colx;
      jrot_norm_alpha <= gram_out_alpha;
      jrot_norm_maxpart <= {1'b0, mx_head[PART_MAG_W-1:0]};
      norm_y_col <= out_tag_coly;
      norm_y_alpha <= gram_out_beta;
      norm_y_max <= mx_head[2*PART_MAG_W-1:PART_MAG_W];
    end else if (norm_y_pending) begin
      jrot_norm_col <= norm_y_col;
      jrot_norm_alpha <= norm_y_alpha;
      jrot_norm_maxpart <= {1'b0, norm_y_max};
    end
  end

  assign jrot_idle = !(|{arr_valid_pipe, hi_valid, lane_valid_pipe, wb_q_pending, jrot_mem_we, g_valid,
      gram_busy, mid_valid, tree_valid_pipe, norm_y_pending, jrot_gram_valid, jrot_norm_valid, jrot_vec_valid});

endmodule
