module wrap_mac_seq (
    clk,
    rst_n,
    mac_seq_start,
    mac_op_q,
    mac_hbuf_q,
    mac_vbuf_q,
    ctl_job_m,
    ctl_job_l,
    ctl_job_n,
    ctl_user_nrx,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_layer_user,
    mac_bank_busy,
    mac_mema_req,
    mac_mema_region,
    mac_mema_buf,
    mac_mema_col,
    mac_mema_major,
    mac_mema_minor,
    mac_mems_req,
    mac_mems_region,
    mac_mems_buf,
    mac_mems_col,
    mac_mems_major,
    mac_mems_minor,
    mac_t_req,
    mac_t_layer,
    mac_t_col,
    mac_x_req,
    mac_x_row,
    mac_x_col,
    mac_seq_busy,
    mac_seq_valid,
    mac_seq_first,
    mac_seq_last,
    mac_seq_slot,
    mac_seq_bank,
    mac_seq_layer,
    mac_seq_base,
    mac_seq_pass,
    mac_seq_claim,
    mac_seq_fam_a,
    mac_seq_groups,
    mac_seq_rows,
    mac_seq_lane_group,
    mac_seq_lane_offset,
    mac_seq_lane_fam_a,
    req_key
);
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam GROUP_W = LANE_W + 1;
  localparam OFFSET_LANES = (UST_L_MAX < UST_LANES) ? UST_L_MAX : UST_LANES;
  localparam OFFSET_W = (OFFSET_LANES > 16) ? 5 : (OFFSET_LANES > 8) ? 4 : 3;
  localparam PASS_W = 8;
  localparam NRX_W = 3;

  input clk;
  input rst_n;
  input mac_seq_start;
  input [2:0] mac_op_q;
  input mac_hbuf_q;
  input mac_vbuf_q;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input [UST_DIM_W-1:0] ctl_job_n;
  input [NRX_W*UST_K_MAX-1:0] ctl_user_nrx;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  input [1:0] mac_bank_busy;
  output mac_mema_req;
  output [2:0] mac_mema_region;
  output mac_mema_buf;
  output mac_mema_col;
  output [UST_IDX_W-1:0] mac_mema_major;
  output [UST_IDX_W-1:0] mac_mema_minor;
  output mac_mems_req;
  output [2:0] mac_mems_region;
  output mac_mems_buf;
  output mac_mems_col;
  output [UST_IDX_W-1:0] mac_mems_major;
  output [UST_IDX_W-1:0] mac_mems_minor;
  output mac_t_req;
  output [UST_LAYER_W-1:0] mac_t_layer;
  output [1:0] mac_t_col;
  output mac_x_req;
  output [UST_LAYER_W-1:0] mac_x_row;
  output [UST_LAYER_W-1:0] mac_x_col;
  output mac_seq_busy;
  output mac_seq_valid;
  output mac_seq_first;
  output mac_seq_last;
  output [1:0] mac_seq_slot;
  output mac_seq_bank;
  output [UST_LAYER_W-1:0] mac_seq_layer;
  output [UST_IDX_W-1:0] mac_seq_base;
  output [PASS_W-1:0] mac_seq_pass;
  output mac_seq_claim;
  output mac_seq_fam_a;
  output [GROUP_W-1:0] mac_seq_groups;
  output [UST_DIM_W-1:0] mac_seq_rows;
  output [LANE_W*UST_LANES-1:0] mac_seq_lane_group;
  output [OFFSET_W*UST_LANES-1:0] mac_seq_lane_offset;
  output [UST_LANES-1:0] mac_seq_lane_fam_a;
  input req_key;

  wire mems_req;
  wire [UST_IDX_W-1:0] mems_minor;

  ust_mac_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .mac_seq_start(mac_seq_start),
      .mac_op_q(mac_op_q),
      .mac_hbuf_q(mac_hbuf_q),
      .mac_vbuf_q(mac_vbuf_q),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(ctl_job_n),
      .ctl_user_nrx(ctl_user_nrx),
      .ctl_user_row0(ctl_user_row0),
      .ctl_user_layer0(ctl_user_layer0),
      .ctl_layer_user(ctl_layer_user),
      .mac_bank_busy(mac_bank_busy),
      .mac_mema_req(mac_mema_req),
      .mac_mema_region(mac_mema_region),
      .mac_mema_buf(mac_mema_buf),
      .mac_mema_col(mac_mema_col),
      .mac_mema_major(mac_mema_major),
      .mac_mema_minor(mac_mema_minor),
      .mac_mems_req(mems_req),
      .mac_mems_region(mac_mems_region),
      .mac_mems_buf(mac_mems_buf),
      .mac_mems_col(mac_mems_col),
      .mac_mems_major(mac_mems_major),
      .mac_mems_minor(mems_minor),
      .mac_t_req(mac_t_req),
      .mac_t_layer(mac_t_layer),
      .mac_t_col(mac_t_col),
      .mac_x_req(mac_x_req),
      .mac_x_row(mac_x_row),
      .mac_x_col(mac_x_col),
      .mac_seq_busy(mac_seq_busy),
      .mac_seq_valid(mac_seq_valid),
      .mac_seq_first(mac_seq_first),
      .mac_seq_last(mac_seq_last),
      .mac_seq_slot(mac_seq_slot),
      .mac_seq_bank(mac_seq_bank),
      .mac_seq_layer(mac_seq_layer),
      .mac_seq_base(mac_seq_base),
      .mac_seq_pass(mac_seq_pass),
      .mac_seq_claim(mac_seq_claim),
      .mac_seq_fam_a(mac_seq_fam_a),
      .mac_seq_groups(mac_seq_groups),
      .mac_seq_rows(mac_seq_rows),
      .mac_seq_lane_group(mac_seq_lane_group),
      .mac_seq_lane_offset(mac_seq_lane_offset),
      .mac_seq_lane_fam_a(mac_seq_lane_fam_a)
  );

  // the minor field is compared while its request is high, as ust_mem reads it only then
  assign mac_mems_minor = mems_minor & {UST_IDX_W{mems_req}};

  // The request leaves through an exclusive or with a free input, so the port is a net of its own.
  // The masking above then reads the request register instead of a matched port, and the request
  // is still compared for every value of req_key.
  assign mac_mems_req = mems_req ^ req_key;
endmodule
