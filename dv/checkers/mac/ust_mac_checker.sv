module ust_mac_checker (
    input logic clk,
    input logic rst_n,
    input logic ctl_mac_start,
    input logic mac_busy,
    input logic [2:0] mac_op_q,
    input logic mac_done,
    input logic [33:0] mac_pv,
    input logic [6:0] mac_hv_rows,
    input logic mac_mema_req,
    input logic [2:0] mac_mema_region,
    input logic mac_mems_req,
    input logic [2:0] mac_mems_region,
    input logic mac_memw_req,
    input logic mac_memw_we,
    input logic [2:0] mac_memw_region,
    input logic mac_memw_mask_any,
    input logic mac_t_req,
    input logic mac_x_req,
    input logic mac_seq_fam_a,
    input logic mac_seq_claim,
    input logic mac_seq_bank,
    input logic [1:0] mac_bank_busy,
    input logic mac_acc_valid,
    input logic mac_acc_first,
    input logic [1:0] mac_acc_slot,
    input logic mac_acc_bank,
    input logic [7:0] mac_acc_pass,
    input logic mac_cap_valid,
    input logic [1:0] mac_cap_slot,
    input logic mac_cap_bank,
    input logic [7:0] mac_cap_pass,
    input logic mac_drn_valid,
    input logic mac_drn_final,
    input logic mac_rd_bank,
    input logic [1:0] mac_rd_slot,
    input logic mac_pass_wait,
    input logic [1:0] mac_lane_fam_a,
    input logic [1:0] mac_lane_first,
    input logic [1:0] mac_lane_cap_valid,
    input logic [1:0] mac_lane_cap_bank,
    input logic [1:0] mac_lane_cap_slot_all,
    input logic [1:0] mac_lane_cap_slot_any
);

  localparam logic [2:0] MOP_HV = 3'd0;
  localparam logic [2:0] MOP_G = 3'd1;
  localparam logic [2:0] MOP_GRAM = 3'd2;
  localparam logic [2:0] MOP_VX = 3'd3;
  localparam logic [2:0] MOP_MF = 3'd4;
  localparam logic [2:0] MOP_SCALE = 3'd5;
  localparam logic [2:0] MOP_RESCALE = 3'd6;
  localparam logic [2:0] RGN_H = 3'd0;
  localparam logic [2:0] RGN_V = 3'd1;
  localparam logic [2:0] RGN_G = 3'd2;
  localparam logic [2:0] RGN_GRAM = 3'd3;
  localparam logic [2:0] RGN_HVS = 3'd4;

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_OWNED = 2'd1;
  localparam logic [1:0] SLOT_FULL = 2'd2;

  // slot ownership model
  logic [1:0] slot_state[8];
  logic [7:0] slot_owner[8];
  logic [2:0] acc_idx;
  logic [2:0] cap_idx;
  logic [2:0] drn_idx;
  logic all_free;

  assign acc_idx = {mac_acc_bank, mac_acc_slot};
  assign cap_idx = {mac_cap_bank, mac_cap_slot};
  assign drn_idx = {mac_rd_bank, mac_rd_slot};

  always_comb begin
    all_free = 1'b1;
    for (int i = 0; i < 8; i++) if (slot_state[i] != SLOT_FREE) all_free = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) begin
        slot_state[i] <= SLOT_FREE;
        slot_owner[i] <= '0;
      end
    end else begin
      if (mac_drn_valid && mac_drn_final) slot_state[drn_idx] <= SLOT_FREE;
      if (mac_cap_valid) slot_state[cap_idx] <= mac_seq_fam_a ? SLOT_FULL : SLOT_FREE;
      if (mac_acc_valid && mac_acc_first) begin
        slot_state[acc_idx] <= SLOT_OWNED;
        slot_owner[acc_idx] <= mac_acc_pass;
      end
    end
  end

  // a slot is taken only when free, and only its owner adds to it
  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_acc_valid && mac_acc_first |-> slot_state[acc_idx] == SLOT_FREE);
  a_acc_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_acc_valid && !mac_acc_first |->
      slot_state[acc_idx] == SLOT_OWNED && slot_owner[acc_idx] == mac_acc_pass);
  a_cap_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_cap_valid |-> slot_state[cap_idx] == SLOT_OWNED && slot_owner[cap_idx] == mac_cap_pass);
  a_cap_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_cap_valid && mac_acc_valid && mac_acc_first |-> cap_idx != acc_idx);

  // every drain reads a full slot, so a slot drains once per owner
  a_drain_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_drn_valid |-> slot_state[drn_idx] == SLOT_FULL);
  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_drn_valid && mac_drn_final && mac_cap_valid |-> cap_idx != drn_idx);
  a_drain_layer_ops :
  assert property (@(posedge clk) disable iff (!rst_n) mac_drn_valid |-> mac_seq_fam_a);
  a_done_all_drained :
  assert property (@(posedge clk) disable iff (!rst_n) mac_done |-> all_free);
  a_idle_all_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !mac_busy |-> all_free);

  // banks are claimed only once drained
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_seq_claim |-> !mac_bank_busy[mac_seq_bank] && mac_seq_fam_a);

  // start and done
  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_mac_start && !mac_busy |=> mac_busy);
  a_start_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_mac_start && mac_busy && !mac_done |=> $stable(
      mac_op_q
  ));
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mac_done |=> !mac_done);
  a_done_ends_op :
  assert property (@(posedge clk) disable iff (!rst_n) mac_done |-> !mac_busy && $past(mac_busy));
  a_pv_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      mac_pv
  ) |-> mac_done && (mac_op_q == MOP_VX || mac_op_q == MOP_MF || mac_op_q == MOP_SCALE));
  a_hv_rows_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctl_mac_start && !mac_busy
  ) |-> mac_hv_rows == $past(
      mac_hv_rows
  ) || mac_hv_rows == $past(
      mac_hv_rows
  ) + 7'd1);
  a_hv_rows_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_mac_start && !mac_busy |=> mac_hv_rows == 7'd0);

  // requests only while an op runs, each to the regions of its op
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mac_busy |-> !mac_mema_req && !mac_mems_req && !mac_memw_req && !mac_t_req && !mac_x_req);
  a_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_memw_req |-> mac_memw_we && mac_memw_mask_any);
  a_t_in_g :
  assert property (@(posedge clk) disable iff (!rst_n) mac_t_req |-> mac_op_q == MOP_G);
  a_x_in_vx :
  assert property (@(posedge clk) disable iff (!rst_n) mac_x_req |-> mac_op_q == MOP_VX);
  a_mems_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_mems_req |->
      (mac_op_q == MOP_HV && mac_mems_region == RGN_H) ||
      (mac_op_q == MOP_GRAM && mac_mems_region == RGN_G));
  a_mema_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_mema_req |->
      ((mac_op_q == MOP_HV || mac_op_q == MOP_SCALE || mac_op_q == MOP_RESCALE) &&
       mac_mema_region == RGN_V) ||
      ((mac_op_q == MOP_G || mac_op_q == MOP_MF) && mac_mema_region == RGN_H) ||
      ((mac_op_q == MOP_GRAM || mac_op_q == MOP_VX) && mac_mema_region == RGN_G));
  a_memw_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_memw_req |->
      (mac_op_q == MOP_HV && mac_memw_region == RGN_HVS) ||
      (mac_op_q == MOP_G && mac_memw_region == RGN_G) ||
      (mac_op_q == MOP_GRAM && mac_memw_region == RGN_GRAM) ||
      ((mac_op_q == MOP_VX || mac_op_q == MOP_MF || mac_op_q == MOP_SCALE ||
        mac_op_q == MOP_RESCALE) && mac_memw_region == RGN_V));

  // the lane copies agree with the register they copy, all of them (and) and any of them (or)
  a_lane_fam_a :
  assert property (@(posedge clk) disable iff (!rst_n) mac_lane_fam_a == {2{mac_seq_fam_a}});
  a_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n) mac_lane_first == {2{mac_acc_first}});
  a_lane_cap_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mac_lane_cap_valid == {2{mac_cap_valid}});
  a_lane_cap_bank :
  assert property (@(posedge clk) disable iff (!rst_n) mac_lane_cap_bank == {2{mac_cap_bank}});
  a_lane_cap_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_lane_cap_slot_all == mac_cap_slot && mac_lane_cap_slot_any == mac_cap_slot);

  // corners seen, read by the testbench at the end of the run
  int unsigned seen_both_banks;
  int unsigned seen_drain_capture;
  int unsigned seen_start_busy;
  int unsigned seen_pass_wait;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mac_bank_busy == 2'b11) seen_both_banks <= seen_both_banks + 1;
      if (mac_drn_valid && mac_cap_valid) seen_drain_capture <= seen_drain_capture + 1;
      if (ctl_mac_start && mac_busy) seen_start_busy <= seen_start_busy + 1;
      if (mac_pass_wait) seen_pass_wait <= seen_pass_wait + 1;
    end
  end

  initial begin
    seen_both_banks = 0;
    seen_drain_capture = 0;
    seen_start_busy = 0;
    seen_pass_wait = 0;
  end

endmodule
