module ust_mac_drain (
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

  // the shared definitions are mostly unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = (UST_LANES > 16) ? 5 : (UST_LANES > 8) ? 4 : 3;
  localparam GROUP_W = LANE_W + 1;
  localparam VEC_W = UST_CWIDE_W * UST_LANES;
  localparam SHIFT_W = LANE_W + 1;
  localparam OUT_LANES = (UST_L_MAX < UST_LANES) ? UST_L_MAX : UST_LANES;
  localparam SLOTS = 8;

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
  output mac_rd_bank;
  output [1:0] mac_rd_slot;
  output reg [1:0] mac_bank_busy;
  output mac_drn_valid;
  output mac_drn_final;
  output mac_drain_busy;
  output reg mac_memw_req;
  output reg mac_memw_we;
  output reg [2:0] mac_memw_region;
  output reg mac_memw_buf;
  output reg mac_memw_col;
  output reg [UST_IDX_W-1:0] mac_memw_major;
  output reg [UST_IDX_W-1:0] mac_memw_minor;
  output reg [UST_LANES-1:0] mac_memw_mask;
  output reg [VEC_W-1:0] mac_memw_wdata;
  output reg [UST_DIM_W-1:0] mac_hv_rows;

  wire op_hv = (mac_op_q == UST_MOP_HV);
  wire op_g = (mac_op_q == UST_MOP_G);

  // slots holding a result that is not yet written
  reg [SLOTS-1:0] drn_full;

  // row walk over the captured slots
  reg [UST_DIM_W-1:0] drn_row;
  reg [GROUP_W-1:0] drn_group;
  reg [SHIFT_W-1:0] drn_shift;
  reg [1:0] drn_slot;
  reg drn_bank;

  wire drn_pending = mac_seq_fam_a && (drn_row < mac_seq_rows);
  assign mac_drn_valid = drn_pending && drn_full[{drn_bank, drn_slot}];
  wire drn_last_row = (drn_row == mac_seq_rows - 1'b1);
  assign mac_drn_final = (drn_group == mac_seq_groups - 1'b1) || drn_last_row;
  wire drn_bank_end = mac_drn_final && ((drn_slot == 2'd3) || drn_last_row);
  assign mac_rd_bank = drn_bank;
  assign mac_rd_slot = drn_slot;

  // A slice op owns one write per slot, so its result is written in the cycle after it leaves
  // the adder and never waits in a bank.
  wire cap_a = mac_cap_valid && mac_seq_fam_a;
  wire cap_b = mac_cap_valid && !mac_seq_fam_a;

  reg drn_valid_s1;
  reg [UST_IDX_W-1:0] drn_row_s1;
  reg [SHIFT_W-1:0] drn_shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_full <= {SLOTS{1'b0}};
      mac_bank_busy <= 2'b00;
      drn_row <= {UST_DIM_W{1'b0}};
      drn_group <= {GROUP_W{1'b0}};
      drn_shift <= {SHIFT_W{1'b0}};
      drn_slot <= 2'd0;
      drn_bank <= 1'b0;
      drn_valid_s1 <= 1'b0;
      drn_row_s1 <= {UST_IDX_W{1'b0}};
      drn_shift_s1 <= {SHIFT_W{1'b0}};
    end else if (mac_drain_init) begin
      drn_full <= {SLOTS{1'b0}};
      mac_bank_busy <= 2'b00;
      drn_row <= {UST_DIM_W{1'b0}};
      drn_group <= {GROUP_W{1'b0}};
      drn_shift <= {SHIFT_W{1'b0}};
      drn_slot <= 2'd0;
      drn_bank <= 1'b0;
      drn_valid_s1 <= 1'b0;
    end else begin
      drn_valid_s1 <= mac_drn_valid;
      drn_row_s1   <= drn_row[UST_IDX_W-1:0];
      drn_shift_s1 <= drn_shift;
      if (mac_seq_claim) mac_bank_busy[mac_seq_bank] <= 1'b1;
      if (cap_a) drn_full[{mac_cap_bank, mac_cap_slot}] <= 1'b1;
      if (mac_drn_valid) begin
        drn_row <= drn_row + 1'b1;
        if (mac_drn_final) begin
          drn_full[{drn_bank, drn_slot}] <= 1'b0;
          drn_group <= {GROUP_W{1'b0}};
          drn_shift <= {SHIFT_W{1'b0}};
          drn_slot <= drn_slot + 1'b1;
          if (drn_bank_end) begin
            drn_slot <= 2'd0;
            drn_bank <= !drn_bank;
            mac_bank_busy[drn_bank] <= 1'b0;
          end
        end else begin
          drn_group <= drn_group + 1'b1;
          drn_shift <= drn_shift + ctl_job_l[SHIFT_W-1:0];
        end
      end
    end
  end

  // group g of a slot sits at lanes g L onward and is written from lane 0
  reg [VEC_W-1:0] drn_shifted;
  reg [VEC_W-1:0] drn_stage;
  integer k;

  always @(*) begin
    drn_stage = mac_lane_slot_q;
    for (k = 0; k < SHIFT_W; k = k + 1) begin
      if (drn_shift_s1[k]) drn_stage = drn_stage >> (UST_CWIDE_W * (1 << k));
    end
    drn_shifted = {VEC_W{1'b0}};
    drn_shifted[UST_CWIDE_W*OUT_LANES-1:0] = drn_stage[UST_CWIDE_W*OUT_LANES-1:0];
  end

  // write masks
  wire [UST_DIM_W-1:0] cap_left = ctl_job_m - {{(UST_DIM_W - UST_IDX_W) {1'b0}}, mac_cap_base};
  reg [UST_LANES-1:0] mask_rows;
  reg [UST_LANES-1:0] mask_slice;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin
      mask_rows[lane]  = (lane < ctl_job_l);
      mask_slice[lane] = (lane < cap_left);
    end
  end

  // write port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_memw_req <= 1'b0;
      mac_memw_we <= 1'b0;
      mac_memw_region <= UST_RGN_HVS;
      mac_memw_buf <= 1'b0;
      mac_memw_col <= 1'b0;
      mac_memw_major <= {UST_IDX_W{1'b0}};
      mac_memw_minor <= {UST_IDX_W{1'b0}};
      mac_memw_mask <= {UST_LANES{1'b0}};
    end else begin
      mac_memw_req <= drn_valid_s1 || cap_b;
      mac_memw_we  <= drn_valid_s1 || cap_b;
      if (mac_seq_fam_a) begin
        mac_memw_region <= op_hv ? UST_RGN_HVS : UST_RGN_GRAM;
        mac_memw_buf <= 1'b0;
        mac_memw_col <= 1'b0;
        mac_memw_major <= drn_row_s1;
        mac_memw_minor <= {UST_IDX_W{1'b0}};
        mac_memw_mask <= drn_valid_s1 ? mask_rows : {UST_LANES{1'b0}};
      end else begin
        mac_memw_region <= op_g ? UST_RGN_G : UST_RGN_V;
        mac_memw_buf <= op_g ? 1'b0 : mac_vbuf_q;
        mac_memw_col <= !op_g;
        mac_memw_major <= {{(UST_IDX_W - UST_LAYER_W) {1'b0}}, mac_cap_layer};
        mac_memw_minor <= mac_cap_base;
        mac_memw_mask <= cap_b ? mask_slice : {UST_LANES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    mac_memw_wdata <= mac_seq_fam_a ? drn_shifted : mac_lane_sum;
  end

  // A row counts once its write has been issued, so a read in any later cycle sees it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_hv_rows <= {UST_DIM_W{1'b0}};
    end else if (mac_drain_init) begin
      mac_hv_rows <= {UST_DIM_W{1'b0}};
    end else if (mac_memw_req && mac_seq_fam_a && op_hv) begin
      mac_hv_rows <= mac_hv_rows + 1'b1;
    end
  end

  assign mac_drain_busy = drn_pending || drn_valid_s1 || mac_memw_req;

endmodule
