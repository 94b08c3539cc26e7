module tb_chol (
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

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [UST_DIM_W-1:0] ctl_job_l;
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
  input [2*UST_CWIDE_W-1:0] user_d_data;
  input mac_x_req;
  input [UST_LAYER_W-1:0] mac_x_row;
  input [UST_LAYER_W-1:0] mac_x_col;
  output [UST_CWIDE_W-1:0] chol_x_data;

  ust_chol u_chol (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_job_l         (ctl_job_l),
      .ctl_layer_user    (ctl_layer_user),
      .ctl_user_layer0   (ctl_user_layer0),
      .pwr_chol_start    (pwr_chol_start),
      .pwr_chol_slot     (pwr_chol_slot),
      .pwr_chol_mu       (pwr_chol_mu),
      .chol_ready        (chol_ready),
      .chol_done         (chol_done),
      .chol_done_slot    (chol_done_slot),
      .chol_ynorm        (chol_ynorm),
      .chol_xnorm        (chol_xnorm),
      .chol_infeasible   (chol_infeasible),
      .chol_pivot_fail   (chol_pivot_fail),
      .chol_min_diag     (chol_min_diag),
      .chol_trace        (chol_trace),
      .chol_max_diag     (chol_max_diag),
      .chol_dnorm        (chol_dnorm),
      .pwr_x_slot        (pwr_x_slot),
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
      .mac_x_req         (mac_x_req),
      .mac_x_row         (mac_x_row),
      .mac_x_col         (mac_x_col),
      .chol_x_data       (chol_x_data)
  );

endmodule
