module tb_jcore (
    clk,
    rst_n,
    jctl_run_start,
    jctl_job_m,
    jctl_job_sweeps,
    jdma_mem_we,
    jdma_mem_addr,
    jdma_mem_data,
    jang_rot_valid,
    jang_rot_pair,
    jang_rot_apply,
    jang_rot_c,
    jang_rot_s,
    jang_rot_ratio,
    jang_sig_valid,
    jout_done,
    jout_bout,
    jout_order,
    jout_inv,
    jdma_vec_start,
    jdma_vec_credit,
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
    jrot_mem_we,
    jrot_mem_addr,
    jrot_mem_data,
    jseq_mem_re,
    jseq_mem_addr,
    jseq_op_valid,
    jseq_op_bubble,
    jseq_op_side,
    jseq_op_slice,
    jseq_op_col,
    jseq_op_pair,
    jseq_op_mode,
    jseq_sweeps_run,
    jseq_rotations,
    jseq_ratio,
    jseq_converged,
    jseq_rank_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input jctl_run_start;
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  input [UST_JEV_SWEEP_W-1:0] jctl_job_sweeps;
  input jdma_mem_we;
  input [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  input [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  input jang_rot_valid;
  input [UST_JEV_PAIR_W-1:0] jang_rot_pair;
  input jang_rot_apply;
  input [UST_WIDE_W-1:0] jang_rot_c;
  input [UST_CWIDE_W-1:0] jang_rot_s;
  input [UST_WIDE_W-1:0] jang_rot_ratio;
  input jang_sig_valid;
  input jout_done;
  input [UST_JEV_DIM_W-1:0] jout_bout;
  input [UST_JEV_ORDER_W-1:0] jout_order;
  input [UST_JEV_LIST_W-1:0] jout_inv;
  input jdma_vec_start;
  input jdma_vec_credit;
  output jrot_gram_valid;
  output [UST_JEV_PAIR_W-1:0] jrot_gram_pair;
  output jrot_gram_pad;
  output [UST_WIDE_W-1:0] jrot_gram_alpha;
  output [UST_WIDE_W-1:0] jrot_gram_beta;
  output [UST_CWIDE_W-1:0] jrot_gram_gamma;
  output jrot_norm_valid;
  output [UST_JEV_COL_W-1:0] jrot_norm_col;
  output [UST_WIDE_W-1:0] jrot_norm_alpha;
  output [UST_WIDE_W-1:0] jrot_norm_maxpart;
  output jrot_vec_valid;
  output [UST_JEV_SLICE_W-1:0] jrot_vec_data;
  output jrot_mem_we;
  output [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  output [UST_JEV_SLICE_W-1:0] jrot_mem_data;
  output jseq_mem_re;
  output [UST_JEV_MADDR_W-1:0] jseq_mem_addr;
  output jseq_op_valid;
  output jseq_op_bubble;
  output jseq_op_side;
  output jseq_op_slice;
  output [UST_JEV_COL_W-1:0] jseq_op_col;
  output [UST_JEV_PAIR_W-1:0] jseq_op_pair;
  output [1:0] jseq_op_mode;
  output [UST_JEV_SWEEP_W-1:0] jseq_sweeps_run;
  output [UST_JEV_ROT_W-1:0] jseq_rotations;
  output [UST_WIDE_W-1:0] jseq_ratio;
  output jseq_converged;
  output jseq_rank_start;

  wire jseq_op_last;
  wire [UST_WIDE_W-1:0] jseq_op_cp;
  wire [UST_WIDE_W-1:0] jseq_op_cq;
  wire [UST_CWIDE_W-1:0] jseq_op_s;
  wire [UST_JEV_SLICE_W-1:0] jmem_rd_data;
  wire jrot_idle;

  ust_jmem u_jmem (
      .clk(clk),
      .rst_n(rst_n),
      .jdma_mem_we(jdma_mem_we),
      .jdma_mem_addr(jdma_mem_addr),
      .jdma_mem_data(jdma_mem_data),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_mem_data(jrot_mem_data),
      .jseq_mem_re(jseq_mem_re),
      .jseq_mem_addr(jseq_mem_addr),
      .jmem_rd_data(jmem_rd_data)
  );

  ust_jseq u_jseq (
      .clk(clk),
      .rst_n(rst_n),
      .jctl_run_start(jctl_run_start),
      .jctl_job_m(jctl_job_m),
      .jctl_job_sweeps(jctl_job_sweeps),
      .jang_rot_valid(jang_rot_valid),
      .jang_rot_pair(jang_rot_pair),
      .jang_rot_apply(jang_rot_apply),
      .jang_rot_c(jang_rot_c),
      .jang_rot_s(jang_rot_s),
      .jang_rot_ratio(jang_rot_ratio),
      .jang_sig_valid(jang_sig_valid),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_idle(jrot_idle),
      .jout_done(jout_done),
      .jout_bout(jout_bout),
      .jout_order(jout_order),
      .jout_inv(jout_inv),
      .jdma_vec_start(jdma_vec_start),
      .jdma_vec_credit(jdma_vec_credit),
      .jseq_mem_re(jseq_mem_re),
      .jseq_mem_addr(jseq_mem_addr),
      .jseq_op_valid(jseq_op_valid),
      .jseq_op_bubble(jseq_op_bubble),
      .jseq_op_side(jseq_op_side),
      .jseq_op_slice(jseq_op_slice),
      .jseq_op_last(jseq_op_last),
      .jseq_op_col(jseq_op_col),
      .jseq_op_pair(jseq_op_pair),
      .jseq_op_mode(jseq_op_mode),
      .jseq_op_cp(jseq_op_cp),
      .jseq_op_cq(jseq_op_cq),
      .jseq_op_s(jseq_op_s),
      .jseq_sweeps_run(jseq_sweeps_run),
      .jseq_rotations(jseq_rotations),
      .jseq_ratio(jseq_ratio),
      .jseq_converged(jseq_converged),
      .jseq_rank_start(jseq_rank_start)
  );

  ust_jrot u_jrot (
      .clk(clk),
      .rst_n(rst_n),
      .jctl_job_m(jctl_job_m),
      .jseq_op_valid(jseq_op_valid),
      .jseq_op_bubble(jseq_op_bubble),
      .jseq_op_side(jseq_op_side),
      .jseq_op_slice(jseq_op_slice),
      .jseq_op_last(jseq_op_last),
      .jseq_op_col(jseq_op_col),
      .jseq_op_pair(jseq_op_pair),
      .jseq_op_mode(jseq_op_mode),
      .jseq_op_cp(jseq_op_cp),
      .jseq_op_cq(jseq_op_cq),
      .jseq_op_s(jseq_op_s),
      .jmem_rd_data(jmem_rd_data),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_mem_data(jrot_mem_data),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_gram_pair(jrot_gram_pair),
      .jrot_gram_pad(jrot_gram_pad),
      .jrot_gram_alpha(jrot_gram_alpha),
      .jrot_gram_beta(jrot_gram_beta),
      .jrot_gram_gamma(jrot_gram_gamma),
      .jrot_norm_valid(jrot_norm_valid),
      .jrot_norm_col(jrot_norm_col),
      .jrot_norm_alpha(jrot_norm_alpha),
      .jrot_norm_maxpart(jrot_norm_maxpart),
      .jrot_vec_valid(jrot_vec_valid),
      .jrot_vec_data(jrot_vec_data),
      .jrot_idle(jrot_idle)
  );

endmodule
