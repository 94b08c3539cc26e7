module wrap_drain (
    clk,
    rst_n,
    mac_drain_init,
    mac_op_q,
    mac_vbuf_q,
    ctl_job_m,
    ctl_job_l,
    mac_seq_fam_a,
    mac_seq_groups,
    mac_seq_rows,
    mac_seq_claim,
    mac_seq_bank,
    mac_cap_valid,
    mac_cap_bank,
    mac_cap_slot,
    mac_cap_layer,
    mac_cap_base,
    mac_lane_sum,
    mac_lane_slot_q,
    mask_key,
    mac_rd_bank,
    mac_rd_slot,
    mac_bank_busy,
    mac_drn_valid,
    mac_drn_final,
    mac_drain_busy,
    mac_memw_req,
    mac_memw_we,
    mac_memw_region,
    mac_memw_buf,
    mac_memw_col,
    mac_memw_major,
    mac_memw_minor,
    mac_memw_mask,
    mac_memw_wdata,
    mac_hv_rows
);
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam GROUP_W = LANE_W + 1;
  localparam VEC_W = UST_CWIDE_W * UST_LANES;
  localparam [UST_DIM_W-1:0] L_LIMIT = UST_L_MAX;

  input clk;
  input rst_n;
  input mac_drain_init;
  input [2:0] mac_op_q;
  input mac_vbuf_q;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_l;
  input mac_seq_fam_a;
  input [GROUP_W-1:0] mac_seq_groups;
  input [UST_DIM_W-1:0] mac_seq_rows;
  input mac_seq_claim;
  input mac_seq_bank;
  input mac_cap_valid;
  input mac_cap_bank;
  input [1:0] mac_cap_slot;
  input [UST_LAYER_W-1:0] mac_cap_layer;
  input [UST_IDX_W-1:0] mac_cap_base;
  input [VEC_W-1:0] mac_lane_sum;
  input [VEC_W-1:0] mac_lane_slot_q;
  input [UST_LANES-1:0] mask_key;
  output mac_rd_bank;
  output [1:0] mac_rd_slot;
  output [1:0] mac_bank_busy;
  output mac_drn_valid;
  output mac_drn_final;
  output mac_drain_busy;
  output mac_memw_req;
  output mac_memw_we;
  output [2:0] mac_memw_region;
  output mac_memw_buf;
  output mac_memw_col;
  output [UST_IDX_W-1:0] mac_memw_major;
  output [UST_IDX_W-1:0] mac_memw_minor;
  output [UST_LANES-1:0] mac_memw_mask;
  output [VEC_W-1:0] mac_memw_wdata;
  output [UST_DIM_W-1:0] mac_hv_rows;

  wire [UST_LANES-1:0] drain_mask;
  wire [VEC_W-1:0] drain_wdata;

  // Assumption at the drain's ports: ctl_job_l is at most L_max in the cycle after a drain step
  // (mac_drn_valid outside mac_drain_init), the cycle in which the drain forms the write mask
  // from it. 12_mac.sby and 12_ctl.sby prove that the block holds it. drained_q follows
  // drn_valid_s1 of the drain, and where the assumption applies ctl_job_l is replaced by L_max,
  // so the proof covers every input sequence that meets it.
  // drained_q starts high, which applies the assumption in the first cycle too. Without that the
  // proof starts from states with drn_valid_s1 high and drained_q low, which reset never gives.
  // Out of reset the drain reads no ctl_job_l in the first cycle, so no real trace is excluded.
  reg drained_q = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drained_q <= 1'b0;
    else drained_q <= mac_drn_valid && !mac_drain_init;
  end

  wire [UST_DIM_W-1:0] job_l_fit = (drained_q && (ctl_job_l > L_LIMIT)) ? L_LIMIT : ctl_job_l;

  ust_mac_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .mac_drain_init(mac_drain_init),
      .mac_op_q(mac_op_q),
      .mac_vbuf_q(mac_vbuf_q),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(job_l_fit),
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
      .mac_memw_mask(drain_mask),
      .mac_memw_wdata(drain_wdata),
      .mac_hv_rows(mac_hv_rows)
  );

  // write data is compared on the lanes that the mask writes, which is all that ust_mem and
  // ust_mac_power read of it
  genvar lane;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_seen
      assign mac_memw_wdata[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          drain_wdata[lane*UST_CWIDE_W+:UST_CWIDE_W] & {UST_CWIDE_W{drain_mask[lane]}};
    end
  endgenerate

  // The mask leaves through an exclusive or with a free input, so the port is a net of its own.
  // The masking above then reads the drain's register instead of a matched port, and the mask is
  // still compared for every value of mask_key.
  assign mac_memw_mask = drain_mask ^ mask_key;
endmodule
