module ust_chol_checker (
    input logic clk,
    input logic rst_n,
    input logic pwr_chol_start,
    input logic [1:0] pwr_chol_slot,
    input logic chol_ready,
    input logic chol_done,
    input logic [1:0] chol_done_slot,
    input logic [34*4+32*2+1:0] chol_results,
    input logic [1:0] pwr_x_slot,
    input logic mac_x_req,
    input logic chol_mem_req,
    input logic [2:0] chol_mem_region,
    input logic chol_mem_buf,
    input logic chol_mem_col,
    input logic [5:0] chol_mem_minor,
    input logic chol_d_req,
    input logic [2:0] chol_busy,
    input logic [5:0] chol_slot_flat,
    input logic [2:0] chol_op_req,
    input logic [2:0] chol_op_first,
    input logic chol_grant0,
    input logic [2:0] chol_grant0_mask,
    input logic [2:0] chol_grant1_mask,
    input logic chol_ld_active,
    input logic [2:0] chol_ld_owner,
    input logic chol_ld_valid
);

  localparam int ENGINES = 3;
  localparam int LOAD_TO_FMS = 8;
  localparam logic [2:0] RGN_GRAM = 3'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [1:0] slot_of[ENGINES];
  logic [3:0] slot_open;
  logic [ENGINES-1:0] owner_mask;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) slot_of[e] = chol_slot_flat[2*e+:2];
    owner_mask = chol_ld_active ? chol_ld_owner : '0;
  end

  // slots with a probe started and not yet reported
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (pwr_chol_start && chol_ready && pwr_chol_slot == s) slot_open[s] <= 1'b1;
        else if (chol_done && chol_done_slot == s) slot_open[s] <= 1'b0;
      end
    end
  end

  // start and done handshake
  start_only_when_ready :
  assert property (pwr_chol_start |-> chol_ready);
  ready_while_room :
  assert property (chol_ready == (chol_busy != '1));
  start_into_free_slot :
  assert property (pwr_chol_start |-> !slot_open[pwr_chol_slot]);
  done_one_cycle :
  assert property (chol_done |=> !chol_done);
  done_names_open_slot :
  assert property (chol_done |-> slot_open[chol_done_slot]);
  results_held :
  assert property (!chol_done |-> $stable(chol_results) && $stable(chol_done_slot));

  // a slot holds one probe or the incumbent named by pwr_x_slot, never both
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    probe_not_in_incumbent :
    assert property (chol_busy[e] |-> pwr_x_slot != slot_of[e]);
    x_read_not_of_probe :
    assert property (mac_x_req && chol_busy[e] |-> pwr_x_slot != slot_of[e]);
    for (genvar f = e + 1; f < ENGINES; f++) begin : g_other
      slots_apart :
      assert property (chol_busy[e] && chol_busy[f] |-> slot_of[e] != slot_of[f]);
    end
  end

  // read requests
  gram_row_read :
  assert property (chol_mem_req |->
      chol_busy != '0 && chol_mem_region == RGN_GRAM && !chol_mem_buf && !chol_mem_col &&
      chol_mem_minor == 0);
  d_row_read :
  assert property (chol_d_req == chol_mem_req);

  // scheduler: requesters only, two different probes, a running load holds unit 0 and its probe
  grant_only_requests :
  assert property (((chol_grant0_mask | chol_grant1_mask) & ~chol_op_req) == '0);
  grants_apart :
  assert property ((chol_grant0_mask & chol_grant1_mask) == '0);
  first_ops_on_unit0 :
  assert property ((chol_grant1_mask & chol_op_first) == '0);
  load_holds_unit0 :
  assert property (chol_ld_active |-> chol_grant0_mask == '0 && (chol_grant1_mask & owner_mask) == '0);
  fms_one_source :
  assert property (chol_ld_valid |-> !$past(chol_grant0, LOAD_TO_FMS));

endmodule

bind ust_chol ust_chol_checker u_chol_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pwr_chol_start(pwr_chol_start),
    .pwr_chol_slot(pwr_chol_slot),
    .chol_ready(chol_ready),
    .chol_done(chol_done),
    .chol_done_slot(chol_done_slot),
    .chol_results({
      chol_ynorm,
      chol_xnorm,
      chol_min_diag,
      chol_trace,
      chol_max_diag,
      chol_dnorm,
      chol_infeasible,
      chol_pivot_fail
    }),
    .pwr_x_slot(pwr_x_slot),
    .mac_x_req(mac_x_req),
    .chol_mem_req(chol_mem_req),
    .chol_mem_region(chol_mem_region),
    .chol_mem_buf(chol_mem_buf),
    .chol_mem_col(chol_mem_col),
    .chol_mem_minor(chol_mem_minor),
    .chol_d_req(chol_d_req),
    .chol_busy(chol_busy),
    .chol_slot_flat(chol_slot_flat),
    .chol_op_req(chol_op_req),
    .chol_op_first(chol_op_first),
    .chol_grant0(chol_grant0),
    .chol_grant0_mask(chol_grant0_mask),
    .chol_grant1_mask(chol_grant1_mask),
    .chol_ld_active(chol_ld_active),
    .chol_ld_owner(chol_ld_owner),
    .chol_ld_valid(chol_ld_valid)
);

module ust_chol_engine_checker (
    input logic clk,
    input logic rst_n,
    input logic chol_busy,
    input logic chol_start,
    input logic [4:0] chol_l,
    input logic eng_op_req,
    input logic eng_op_grant,
    input logic chol_ld_issue,
    input logic [4:0] chol_ld_next,
    input logic chol_a_rd_en,
    input logic [3:0] chol_a_rd_addr,
    input logic chol_a_rd_op,
    input logic chol_a_wr_en,
    input logic [3:0] chol_a_wr_addr,
    input logic chol_x_rd_en,
    input logic [3:0] chol_x_rd_addr,
    input logic chol_x_rd_op,
    input logic chol_x_wr_en,
    input logic [3:0] chol_x_wr_addr,
    input logic [15:0] chol_a_busy,
    input logic [15:0] chol_x_busy,
    input logic chol_pf_pop,
    input logic [3:0] chol_pf_count,
    input logic chol_sum_in_op,
    input logic chol_ld_v_s3,
    input logic chol_ps_go,
    input logic chol_bs_v,
    input logic [4:0] chol_ps_row,
    input logic chol_ps_want,
    input logic chol_sc_out_piv,
    input logic chol_sc_out_x,
    input logic [4:0] chol_sc_out_row,
    input logic chol_out_land,
    input logic [4:0] chol_out_row,
    input logic chol_fwd_pend,
    input logic chol_fwd_issue,
    input logic [4:0] chol_fwd_eff_k,
    input logic [4:0] chol_fwd_eff_i,
    input logic chol_piv_r_valid,
    input logic [4:0] chol_piv_r_row,
    input logic chol_bk_issue,
    input logic chol_land_soon,
    input logic chol_enter_fwd,
    input logic [4:0] chol_enter_k,
    input logic chol_pa_pend,
    input logic chol_px_pend,
    input logic chol_xh_pend,
    input logic chol_norm_y_busy,
    input logic chol_norm_x_busy,
    input logic chol_next_soon,
    input logic chol_bk_next,
    input logic eng_retire,
    input logic eng_finish
);

  localparam int ROWS = 16;
  localparam int GRANT_TO_FMS = 8;
  localparam int PROBE_LIMIT = 4000;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned age;
  logic [4:0] pivot_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 0;
      pivot_expect <= '0;
    end else if (chol_start) begin
      age <= 0;
      pivot_expect <= '0;
    end else begin
      if (chol_busy) age <= age + 1;
      if (chol_sc_out_piv) pivot_expect <= pivot_expect + 5'd1;
    end
  end

  start_when_idle :
  assert property (chol_start |-> !chol_busy);
  probe_finishes :
  assert property (chol_busy |-> age < PROBE_LIMIT);
  retire_when_finished :
  assert property (eng_retire |-> eng_finish && chol_busy);
  finish_holds :
  assert property (eng_finish && !eng_retire |=> eng_finish);
  grant_with_request :
  assert property (eng_op_grant |-> eng_op_req && chol_busy);
  load_row_in_range :
  assert property (chol_ld_issue |-> chol_busy && chol_ld_next < chol_l);

  // Rows with a write on its way: set by a load pick, a read-modify-write read or a finished
  // pivot or X row, cleared by the write that lands.
  logic [ROWS-1:0] a_pending;
  logic [ROWS-1:0] x_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending <= '0;
      x_pending <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        if ((chol_ld_issue && chol_ld_next == row) || (chol_a_rd_en && chol_a_rd_op &&
                                                       chol_a_rd_addr == row)) begin
          a_pending[row] <= 1'b1;
        end else if (chol_a_wr_en && chol_a_wr_addr == row) begin
          a_pending[row] <= 1'b0;
        end
        if ((chol_x_rd_en && chol_x_rd_op && chol_x_rd_addr == row) ||
            ((chol_sc_out_piv || chol_sc_out_x) && chol_sc_out_row == row)) begin
          x_pending[row] <= 1'b1;
        end else if (chol_x_wr_en && chol_x_wr_addr == row) begin
          x_pending[row] <= 1'b0;
        end
      end
    end
  end

  a_read_after_write :
  assert property (chol_a_rd_en |-> !a_pending[chol_a_rd_addr]);
  x_read_after_write :
  assert property (chol_x_rd_en |-> !x_pending[chol_x_rd_addr]);
  a_no_read_during_write :
  assert property (chol_a_rd_en && chol_a_wr_en |-> chol_a_rd_addr != chol_a_wr_addr);
  x_no_read_during_write :
  assert property (chol_x_rd_en && chol_x_wr_en |-> chol_x_rd_addr != chol_x_wr_addr);
  a_board_covers :
  assert property ((a_pending & ~chol_a_busy) == '0);
  x_board_covers :
  assert property ((x_pending & ~chol_x_busy) == '0);
  writes_only_while_busy :
  assert property (chol_a_wr_en || chol_x_wr_en |-> chol_busy);

  // multiplier FIFO
  pf_no_underflow :
  assert property (chol_pf_pop |-> chol_pf_count != 0);
  pf_empty_at_finish :
  assert property (eng_finish |-> chol_pf_count == 0);

  // shared stages never meet, and held registers are free before they reload
  adder_one_source :
  assert property (!(chol_sum_in_op && chol_ld_v_s3));
  scaler_one_source :
  assert property (!(chol_ps_go && chol_bs_v));
  pivots_in_order :
  assert property (chol_sc_out_piv |-> chol_sc_out_row == pivot_expect && chol_sc_out_row < chol_l);
  pivot_row_free :
  assert property (chol_sc_out_piv |-> !chol_pa_pend && !chol_px_pend && !chol_norm_y_busy);
  x_hold_free :
  assert property (chol_sc_out_x |-> !chol_xh_pend && !chol_norm_x_busy);
  one_next_vector :
  assert property (chol_next_soon |-> !chol_bk_next);

  // Pivot rows land in order, one waits at most, and a landing never
  // overwrites the vector register of a row that is still to be scaled.
  logic [4:0] land_expect;
  logic [4:0] q_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_expect <= '0;
      q_seen <= '0;
    end else if (chol_start) begin
      land_expect <= '0;
      q_seen <= '0;
    end else begin
      if (chol_out_land) land_expect <= land_expect + 5'd1;
      if (chol_piv_r_valid) q_seen <= q_seen + 5'd1;
    end
  end

  landings_in_order :
  assert property (chol_out_land |-> chol_out_row == land_expect && chol_out_row < chol_l);
  landing_not_lost :
  assert property (chol_land_soon |-> !chol_fwd_pend);
  landing_follows_soon :
  assert property (chol_land_soon |=> chol_out_land);
  landing_keeps_unscaled_row :
  assert property (chol_out_land && chol_ps_want |-> chol_ps_row[0] != chol_out_row[0]);
  forward_enters_after_landing :
  assert property (chol_enter_fwd |-> chol_enter_k < land_expect ||
      (chol_out_land && chol_out_row == chol_enter_k));
  forward_target_below_l :
  assert property (chol_fwd_issue |-> chol_fwd_eff_i > chol_fwd_eff_k && chol_fwd_eff_i < chol_l);
  one_grant_kind :
  assert property (!(chol_fwd_issue && chol_bk_issue));

  // A forward op of step k takes q_k at the fused multiply-subtract, GRANT_TO_FMS cycles after
  // its grant: q_k has left the pivot unit by then, and q_(k+2), which shares its register, has
  // not.
  logic [GRANT_TO_FMS:1] fwd_v;
  logic [4:0] fwd_k[1:GRANT_TO_FMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_v <= '0;
    end else begin
      fwd_v <= {fwd_v[GRANT_TO_FMS-1:1], chol_fwd_issue};
    end
  end

  always_ff @(posedge clk) begin
    fwd_k[1] <= chol_fwd_eff_k;
    for (int n = 2; n <= GRANT_TO_FMS; n++) fwd_k[n] <= fwd_k[n-1];
  end

  q_ready_at_fms :
  assert property (fwd_v[GRANT_TO_FMS] |->
      (q_seen > fwd_k[GRANT_TO_FMS]) ||
      (chol_piv_r_valid && chol_piv_r_row == fwd_k[GRANT_TO_FMS]));
  q_not_replaced_at_fms :
  assert property (fwd_v[GRANT_TO_FMS] |->
      q_seen <= fwd_k[GRANT_TO_FMS] + 5'd2 &&
      !(chol_piv_r_valid && chol_piv_r_row == fwd_k[GRANT_TO_FMS] + 5'd2));

endmodule

bind ust_chol_engine ust_chol_engine_checker u_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chol_busy(chol_busy),
    .chol_start(chol_start),
    .chol_l(chol_l),
    .eng_op_req(eng_op_req),
    .eng_op_grant(eng_op_grant),
    .chol_ld_issue(chol_ld_issue),
    .chol_ld_next(chol_ld_next),
    .chol_a_rd_en(chol_a_rd_en),
    .chol_a_rd_addr(4'(chol_a_rd_addr)),
    .chol_a_rd_op(chol_a_rd_op),
    .chol_a_wr_en(chol_a_wr_en),
    .chol_a_wr_addr(4'(chol_a_wr_addr)),
    .chol_x_rd_en(chol_x_rd_en),
    .chol_x_rd_addr(4'(chol_x_rd_addr)),
    .chol_x_rd_op(chol_x_rd_op),
    .chol_x_wr_en(chol_x_wr_en),
    .chol_x_wr_addr(4'(chol_x_wr_addr)),
    .chol_a_busy(16'(chol_a_busy)),
    .chol_x_busy(16'(chol_x_busy)),
    .chol_pf_pop(chol_pf_pop),
    .chol_pf_count(chol_pf_count),
    .chol_sum_in_op(chol_sum_in_op),
    .chol_ld_v_s3(chol_ld_v_s3),
    .chol_ps_go(chol_ps_go),
    .chol_bs_v(chol_bs_v),
    .chol_ps_row(chol_ps_row),
    .chol_ps_want(chol_ps_want),
    .chol_sc_out_piv(chol_sc_out_piv),
    .chol_sc_out_x(chol_sc_out_x),
    .chol_sc_out_row(chol_sc_out_row),
    .chol_out_land(chol_out_land),
    .chol_out_row(chol_out_row),
    .chol_fwd_pend(chol_fwd_pend),
    .chol_fwd_issue(chol_fwd_issue),
    .chol_fwd_eff_k(chol_fwd_eff_k),
    .chol_fwd_eff_i(chol_fwd_eff_i),
    .chol_piv_r_valid(chol_piv_r_valid),
    .chol_piv_r_row(chol_piv_r_row),
    .chol_bk_issue(chol_bk_issue),
    .chol_land_soon(chol_land_soon),
    .chol_enter_fwd(chol_enter_fwd),
    .chol_enter_k(chol_enter_k),
    .chol_pa_pend(chol_pa_pend),
    .chol_px_pend(chol_px_pend),
    .chol_xh_pend(chol_xh_pend),
    .chol_norm_y_busy(chol_norm_y_busy),
    .chol_norm_x_busy(chol_norm_x_busy),
    .chol_next_soon(chol_next_soon),
    .chol_bk_next(chol_bk_next),
    .eng_retire(eng_retire),
    .eng_finish(eng_finish)
);

// The pivot unit gives one known result per start, a fixed time later.
module ust_chol_pivot_checker (
    input logic clk,
    input logic rst_n,
    input logic piv_start,
    input logic piv_valid,
    input logic piv_fail,
    input logic [31:0] piv_r,
    input logic [33:0] piv_q
);

  localparam int LAT = 7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  result_after_start :
  assert property (piv_valid |-> $past(piv_start, LAT));
  start_gives_result :
  assert property (piv_start |-> ##LAT piv_valid);
  fail_with_result :
  assert property (piv_fail |-> piv_valid);
  results_known :
  assert property (piv_valid |-> !$isunknown(piv_r) && !$isunknown(piv_q));

endmodule

bind ust_chol_pivot ust_chol_pivot_checker u_pivot_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .piv_start(piv_start),
    .piv_valid(piv_valid),
    .piv_fail (piv_fail),
    .piv_r    (piv_r),
    .piv_q    (piv_q)
);

// The multiplier queue of back substitution never takes a result it has no room for.
module ust_chol_fetch_checker (
    input logic clk,
    input logic rst_n,
    input logic fetch_push,
    input logic fetch_pop,
    input logic [3:0] fetch_count,
    input logic [3:0] fetch_fly
);

  localparam int DEPTH = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  push_with_room :
  assert property (fetch_push |-> fetch_count < DEPTH || fetch_pop);
  pop_when_held :
  assert property (fetch_pop |-> fetch_count != 0);
  reads_within_slots :
  assert property (fetch_count + fetch_fly <= DEPTH);

endmodule

bind ust_chol_fetch ust_chol_fetch_checker u_fetch_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_push (fetch_push),
    .fetch_pop  (fetch_pop),
    .fetch_count(fetch_count),
    .fetch_fly  (fetch_fly)
);

// The cross products of every lane see the same multiplier as the direct ones, and both halves
// of a lane the same scale. The copies are loaded in every cycle and never reset, so they agree
// from the second clock edge on, not before (a random start state).
module ust_chol_rowop_checker #(
    parameter int LANES = 17,
    parameter int SCALE_W = 34
) (
    input logic clk,
    input logic [LANES*64-1:0] rowop_mult,
    input logic [LANES*64-1:0] rowop_cross,
    input logic [2*LANES*SCALE_W-1:0] rowop_scale
);

  cross_copy_of_multiplier :
  assert property (@(posedge clk) 1'b1 |=> rowop_cross === rowop_mult);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    one_scale_a_lane :
    assert property (@(posedge clk) 1'b1 |=> rowop_scale[2*lane*SCALE_W+:SCALE_W] ===
        rowop_scale[(2*lane+1)*SCALE_W+:SCALE_W]);
  end

endmodule

bind ust_chol_rowop ust_chol_rowop_checker #(
    .LANES  (LANES),
    .SCALE_W(UST_XWIDE_W)
) u_rowop_checker (
    .clk        (clk),
    .rowop_mult (rowop_mult),
    .rowop_cross(rowop_cross),
    .rowop_scale(rowop_scale)
);
