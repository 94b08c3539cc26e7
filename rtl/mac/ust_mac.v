module ust_mac (
    clk,
    rst_n,
    ctl_mac_start,
    ctl_mac_op,
    ctl_mac_hbuf,
    ctl_mac_vbuf,
    ctl_mac_scale,
    ctl_job_m,
    ctl_job_l,
    ctl_job_n,
    ctl_user_nrx,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_layer_user,
    mac_done,
    mac_pv,
    mac_hv_rows,
    mac_mema_req,
    mac_mema_region,
    mac_mema_buf,
    mac_mema_col,
    mac_mema_major,
    mac_mema_minor,
    mem_mac_mema_rdata,
    mac_mems_req,
    mac_mems_region,
    mac_mems_buf,
    mac_mems_col,
    mac_mems_major,
    mac_mems_minor,
    mem_mac_mems_rdata,
    mac_memw_req,
    mac_memw_we,
    mac_memw_region,
    mac_memw_buf,
    mac_memw_col,
    mac_memw_major,
    mac_memw_minor,
    mac_memw_mask,
    mac_memw_wdata,
    mac_t_req,
    mac_t_layer,
    mac_t_col,
    user_t_data,
    mac_x_req,
    mac_x_row,
    mac_x_col,
    chol_x_data
);

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam GROUP_W = LANE_W + 1;
  localparam OFFSET_LANES = (UST_L_MAX < UST_LANES) ? UST_L_MAX : UST_LANES;
  localparam OFFSET_W = (OFFSET_LANES > 16) ? 5 : (OFFSET_LANES > 8) ? 4 : 3;
  localparam VEC_W = UST_CWIDE_W * UST_LANES;
  localparam NRX_W = 3;
  localparam PASS_W = 8;

  // pipeline positions counted from the request cycle
  localparam OPD_STAGE = UST_RD_LAT + 2;
  localparam ACC_STAGE = OPD_STAGE + UST_CMUL_LAT;
  localparam CAP_STAGE = ACC_STAGE + UST_ADD_LAT;

  // pipeline tag fields
  localparam TAG_VALID = 0;
  localparam TAG_FIRST = 1;
  localparam TAG_LAST = 2;
  localparam TAG_SLOT = 3;
  localparam TAG_BANK = 5;
  localparam TAG_LAYER = 6;
  localparam TAG_BASE = TAG_LAYER + UST_LAYER_W;
  localparam TAG_PASS = TAG_BASE + UST_IDX_W;
  localparam TAG_W = TAG_PASS + PASS_W;

  input clk;
  input rst_n;
  input ctl_mac_start;
  input [2:0] ctl_mac_op;
  input ctl_mac_hbuf;
  input ctl_mac_vbuf;
  input [UST_WIDE_W-1:0] ctl_mac_scale;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input [UST_DIM_W-1:0] ctl_job_n;
  input [NRX_W*UST_K_MAX-1:0] ctl_user_nrx;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  output reg mac_done;
  output reg [UST_XWIDE_W-1:0] mac_pv;
  output [UST_DIM_W-1:0] mac_hv_rows;
  output mac_mema_req;
  output [2:0] mac_mema_region;
  output mac_mema_buf;
  output mac_mema_col;
  output [UST_IDX_W-1:0] mac_mema_major;
  output [UST_IDX_W-1:0] mac_mema_minor;
  input [VEC_W-1:0] mem_mac_mema_rdata;
  output mac_mems_req;
  output [2:0] mac_mems_region;
  output mac_mems_buf;
  output mac_mems_col;
  output [UST_IDX_W-1:0] mac_mems_major;
  output [UST_IDX_W-1:0] mac_mems_minor;
  input [VEC_W-1:0] mem_mac_mems_rdata;
  output mac_memw_req;
  output mac_memw_we;
  output [2:0] mac_memw_region;
  output mac_memw_buf;
  output mac_memw_col;
  output [UST_IDX_W-1:0] mac_memw_major;
  output [UST_IDX_W-1:0] mac_memw_minor;
  output [UST_LANES-1:0] mac_memw_mask;
  output [VEC_W-1:0] mac_memw_wdata;
  output mac_t_req;
  output [UST_LAYER_W-1:0] mac_t_layer;
  output [1:0] mac_t_col;
  input [UST_CWIDE_W-1:0] user_t_data;
  output mac_x_req;
  output [UST_LAYER_W-1:0] mac_x_row;
  output [UST_LAYER_W-1:0] mac_x_col;
  input [UST_CWIDE_W-1:0] chol_x_data;

  // op acceptance
  reg mac_busy;
  reg [2:0] mac_op_q;
  reg mac_hbuf_q;
  reg mac_vbuf_q;
  reg [UST_WIDE_W-1:0] mac_scale_q;
  wire mac_accept = ctl_mac_start && !mac_busy;
  wire mac_v_op = (mac_op_q == UST_MOP_VX) || (mac_op_q == UST_MOP_MF) || (mac_op_q == UST_MOP_SCALE);
  wire mac_start_v_op = (ctl_mac_op == UST_MOP_VX) || (ctl_mac_op == UST_MOP_MF) ||
      (ctl_mac_op == UST_MOP_SCALE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_op_q <= UST_MOP_HV;
      mac_hbuf_q <= 1'b0;
      mac_vbuf_q <= 1'b0;
      mac_scale_q <= UST_WIDE_ZERO;
    end else if (mac_accept) begin
      mac_op_q <= ctl_mac_op;
      mac_hbuf_q <= ctl_mac_hbuf;
      mac_vbuf_q <= ctl_mac_vbuf;
      mac_scale_q <= ctl_mac_scale;
    end
  end

  // issue sequencer
  wire mac_seq_busy;
  wire mac_seq_valid;
  wire mac_seq_first;
  wire mac_seq_last;
  wire [1:0] mac_seq_slot;
  wire mac_seq_bank;
  wire [UST_LAYER_W-1:0] mac_seq_layer;
  wire [UST_IDX_W-1:0] mac_seq_base;
  wire [PASS_W-1:0] mac_seq_pass;
  wire mac_seq_claim;
  wire mac_seq_fam_a;
  wire [GROUP_W-1:0] mac_seq_groups;
  wire [UST_DIM_W-1:0] mac_seq_rows;
  wire [LANE_W*UST_LANES-1:0] mac_seq_lane_group;
  wire [OFFSET_W*UST_LANES-1:0] mac_seq_lane_offset;
  wire [UST_LANES-1:0] mac_seq_lane_fam_a;
  wire [1:0] mac_bank_busy;

  ust_mac_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .mac_seq_start(mac_accept),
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
      .mac_mems_req(mac_mems_req),
      .mac_mems_region(mac_mems_region),
      .mac_mems_buf(mac_mems_buf),
      .mac_mems_col(mac_mems_col),
      .mac_mems_major(mac_mems_major),
      .mac_mems_minor(mac_mems_minor),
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

  // tags follow each issue down the pipeline
  reg [TAG_W-1:0] mac_tag_s[1:CAP_STAGE];
  wire [TAG_W-1:0] mac_tag_s0 = {
    mac_seq_pass,
    mac_seq_base,
    mac_seq_layer,
    mac_seq_bank,
    mac_seq_slot,
    mac_seq_last,
    mac_seq_first,
    mac_seq_valid
  };
  reg mac_pipe_busy;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= CAP_STAGE; stage = stage + 1) mac_tag_s[stage] <= {TAG_W{1'b0}};
    end else begin
      mac_tag_s[1] <= mac_tag_s0;
      for (stage = 2; stage <= CAP_STAGE; stage = stage + 1) mac_tag_s[stage] <= mac_tag_s[stage-1];
    end
  end

  always @(*) begin
    mac_pipe_busy = mac_seq_valid;
    for (stage = 1; stage <= CAP_STAGE; stage = stage + 1) begin
      mac_pipe_busy = mac_pipe_busy | mac_tag_s[stage][TAG_VALID];
    end
  end

  wire [TAG_W-1:0] mac_tag_acc = mac_tag_s[ACC_STAGE];
  wire [TAG_W-1:0] mac_tag_cap = mac_tag_s[CAP_STAGE];
  wire mac_lane_first = mac_tag_s[ACC_STAGE-1][TAG_FIRST];
  wire mac_cap_valid = mac_tag_cap[TAG_VALID] && mac_tag_cap[TAG_LAST];
  wire [1:0] mac_cap_slot = mac_tag_cap[TAG_SLOT+:2];
  wire mac_cap_bank = mac_tag_cap[TAG_BANK];

  // slot owners, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire mac_acc_valid = mac_tag_acc[TAG_VALID];
  wire mac_acc_first = mac_tag_acc[TAG_FIRST];
  wire [1:0] mac_acc_slot = mac_tag_acc[TAG_SLOT+:2];
  wire mac_acc_bank = mac_tag_acc[TAG_BANK];
  wire [PASS_W-1:0] mac_acc_pass = mac_tag_acc[TAG_PASS+:PASS_W];
  wire [PASS_W-1:0] mac_cap_pass = mac_tag_cap[TAG_PASS+:PASS_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // the lane copies of the tag fields, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*UST_LANES-1:0] mac_lane_first_q;
  wire [UST_LANES-1:0] mac_lane_cap_valid;
  wire [UST_LANES-1:0] mac_lane_cap_bank;
  wire [UST_LANES-1:0] mac_lane_cap_slot_low;
  wire [UST_LANES-1:0] mac_lane_cap_slot_high;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_LAYER_W-1:0] mac_cap_layer = mac_tag_cap[TAG_LAYER+:UST_LAYER_W];
  wire [UST_IDX_W-1:0] mac_cap_base = mac_tag_cap[TAG_BASE+:UST_IDX_W];

  // read data and the broadcast scalar of the slice ops
  reg [VEC_W-1:0] mac_vec_s3;
  reg [VEC_W-1:0] mac_sca_s3;
  reg [UST_CWIDE_W-1:0] mac_bsc_s3;
  reg [UST_CWIDE_W-1:0] mac_bsc;

  always @(*) begin
    case (mac_op_q)
      UST_MOP_G: mac_bsc = user_t_data;
      UST_MOP_VX: mac_bsc = chol_x_data;
      UST_MOP_SCALE, UST_MOP_RESCALE: mac_bsc = {UST_WIDE_ZERO, mac_scale_q};
      default: mac_bsc = {UST_WIDE_ZERO, UST_WIDE_ONE};
    endcase
  end

  // operands hold between reads, so idle lanes do not toggle
  wire mac_rdata_valid = mac_tag_s[UST_RD_LAT][TAG_VALID];

  always @(posedge clk) begin
    if (mac_rdata_valid) begin
      mac_vec_s3 <= mem_mac_mema_rdata;
      mac_sca_s3 <= mem_mac_mems_rdata;
      mac_bsc_s3 <= mac_bsc;
    end
  end

  wire mac_conj = (mac_op_q == UST_MOP_GRAM) || (mac_op_q == UST_MOP_VX) || (mac_op_q == UST_MOP_MF);

  // lanes
  wire [VEC_W-1:0] mac_lane_sum;
  wire [VEC_W-1:0] mac_lane_slot_q;
  wire mac_rd_bank;
  wire [1:0] mac_rd_slot;
  wire [TAG_W-1:0] mac_tag_before_cap = mac_tag_s[CAP_STAGE-1];

  genvar lane;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_lane
      wire [LANE_W-1:0] mac_group = mac_seq_lane_group[lane*LANE_W+:LANE_W];
      wire [OFFSET_W-1:0] mac_offset = mac_seq_lane_offset[lane*OFFSET_W+:OFFSET_W];
      wire mac_fam_a = mac_seq_lane_fam_a[lane];

      // capture fields of the tag, one copy for each lane
      // These equal the fields of mac_tag_cap. They carry keep because synthesis joins them
      // with the tag register otherwise, which then drives the slot enables of every lane.
      (* keep *) reg mac_cap_valid_copy;
      (* keep *) reg mac_cap_bank_copy;
      (* keep *) reg [1:0] mac_cap_slot_copy;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mac_cap_valid_copy <= 1'b0;
          mac_cap_bank_copy <= 1'b0;
          mac_cap_slot_copy <= 2'd0;
        end else begin
          mac_cap_valid_copy <= mac_tag_before_cap[TAG_VALID] && mac_tag_before_cap[TAG_LAST];
          mac_cap_bank_copy <= mac_tag_before_cap[TAG_BANK];
          mac_cap_slot_copy <= mac_tag_before_cap[TAG_SLOT+:2];
        end
      end

      assign mac_lane_cap_valid[lane] = mac_cap_valid_copy;
      assign mac_lane_cap_bank[lane] = mac_cap_bank_copy;
      assign mac_lane_cap_slot_low[lane] = mac_cap_slot_copy[0];
      assign mac_lane_cap_slot_high[lane] = mac_cap_slot_copy[1];

      // layer-spanning ops: the scalar of the group and the vector element of the layer
      wire [UST_CWIDE_W-1:0] mac_a = mac_fam_a ? mac_sca_s3[mac_group*UST_CWIDE_W+:UST_CWIDE_W] : mac_bsc_s3;
      wire [UST_CWIDE_W-1:0] mac_b = mac_fam_a ? mac_vec_s3[mac_offset*UST_CWIDE_W+:UST_CWIDE_W] :
          mac_vec_s3[lane*UST_CWIDE_W+:UST_CWIDE_W];

      ust_mac_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .mac_a(mac_a),
          .mac_b(mac_b),
          .mac_conj(mac_conj),
          .mac_first(mac_lane_first),
          .mac_cap(mac_cap_valid_copy && mac_fam_a),
          .mac_cap_bank(mac_cap_bank_copy),
          .mac_cap_slot(mac_cap_slot_copy),
          .mac_rd_bank(mac_rd_bank),
          .mac_rd_slot(mac_rd_slot),
          .mac_sum(mac_lane_sum[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .mac_slot_q(mac_lane_slot_q[lane*UST_CWIDE_W+:UST_CWIDE_W]),
          .mac_first_q(mac_lane_first_q[lane*2+:2])
      );
    end
  endgenerate

  // results to memory
  // drain events, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire mac_drn_valid;
  wire mac_drn_final;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mac_drain_busy;

  ust_mac_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .mac_drain_init(mac_accept),
      .mac_op_q(mac_op_q),
      .mac_vbuf_q(mac_vbuf_q),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(ctl_job_l),
      .mac_seq_fam_a(mac_seq_fam_a),
      .mac_seq_groups(mac_seq_groups),
      .mac_seq_rows(mac_seq_rows),
      .mac_seq_claim(mac_seq_claim),
      .mac_seq_bank(mac_seq_bank),
      .mac_cap_valid(mac_cap_valid),
      .mac_cap_bank(mac_cap_bank),
      .mac_cap_slot(mac_cap_slot),
      .mac_cap_layer(mac_cap_layer),
      .mac_cap_base(mac_cap_base),
      .mac_lane_sum(mac_lane_sum),
      .mac_lane_slot_q(mac_lane_slot_q),
      .mac_rd_bank(mac_rd_bank),
      .mac_rd_slot(mac_rd_slot),
      .mac_bank_busy(mac_bank_busy),
      .mac_drn_valid(mac_drn_valid),
      .mac_drn_final(mac_drn_final),
      .mac_drain_busy(mac_drain_busy),
      .mac_memw_req(mac_memw_req),
      .mac_memw_we(mac_memw_we),
      .mac_memw_region(mac_memw_region),
      .mac_memw_buf(mac_memw_buf),
      .mac_memw_col(mac_memw_col),
      .mac_memw_major(mac_memw_major),
      .mac_memw_minor(mac_memw_minor),
      .mac_memw_mask(mac_memw_mask),
      .mac_memw_wdata(mac_memw_wdata),
      .mac_hv_rows(mac_hv_rows)
  );

  // power of the written V
  wire mac_quiet = mac_busy && !mac_seq_busy && !mac_pipe_busy && !mac_drain_busy;
  wire mac_pw_done;
  wire [UST_XWIDE_W-1:0] mac_pw_sum;

  ust_mac_power u_power (
      .clk(clk),
      .rst_n(rst_n),
      .mac_pw_init(mac_accept && mac_start_v_op),
      .mac_pw_en(mac_busy && mac_v_op),
      .mac_pw_flush(mac_quiet),
      .mac_memw_req(mac_memw_req),
      .mac_memw_mask(mac_memw_mask),
      .mac_memw_wdata(mac_memw_wdata),
      .mac_pw_done(mac_pw_done),
      .mac_pw_sum(mac_pw_sum)
  );

  // completion
  wire mac_finish = mac_v_op ? mac_pw_done : mac_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_busy <= 1'b0;
      mac_done <= 1'b0;
      mac_pv   <= {UST_XWIDE_W{1'b0}};
    end else begin
      mac_done <= 1'b0;
      if (mac_accept) begin
        mac_busy <= 1'b1;
      end else if (mac_busy && mac_finish) begin
        mac_busy <= 1'b0;
        mac_done <= 1'b1;
        if (mac_v_op) mac_pv <= mac_pw_sum;
      end
    end
  end

endmodule
