module ust_chol_issue_checker (
    input logic clk,
    input logic rst_n,
    input logic chol_start,
    input logic [4:0] chol_l,
    input logic chol_land_soon,
    input logic [4:0] chol_soon_row,
    input logic [4:0] chol_soon_target,
    input logic chol_fwd_wait,
    input logic [4:0] chol_fwd_wait_k,
    input logic [4:0] chol_fwd_wait_i,
    input logic chol_fwd_new,
    input logic chol_fwd_want,
    input logic chol_fwd_issue,
    input logic chol_op_first,
    input logic [4:0] chol_fwd_eff_k,
    input logic [4:0] chol_fwd_eff_i,
    input logic [15:0] chol_a_block,
    input logic chol_bk_want,
    input logic chol_bk_issue,
    input logic [4:0] chol_bk_eff_i,
    input logic [15:0] chol_x_block,
    input logic [63:0] chol_pf_mult,
    input logic [63:0] chol_en_bmult,
    input logic [1:0] chol_out_kind,
    input logic [31:0] chol_out_load_bit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // target of a new forward step, formed a cycle ahead of the landing
  soon_target_ready :
  assert property (chol_land_soon |-> chol_soon_target == chol_soon_row + 5'd1);
  wait_target_ready :
  assert property (chol_fwd_wait |-> chol_fwd_wait_i == chol_fwd_wait_k + 5'd1);
  first_grant_takes_next_row :
  assert property (chol_fwd_issue && chol_op_first |-> chol_fwd_eff_i == chol_fwd_eff_k + 5'd1);
  new_step_takes_next_row :
  assert property (chol_fwd_issue && chol_fwd_new |-> chol_fwd_eff_i == chol_fwd_eff_k + 5'd1);
  last_pivot_has_no_target :
  assert property (chol_fwd_new && chol_fwd_eff_k + 5'd1 == chol_l |-> !chol_fwd_want);

  // every request looked up the scoreboard bit of the row it asks for
  forward_target_free :
  assert property (chol_fwd_want |-> chol_fwd_eff_i < chol_l && !chol_a_block[chol_fwd_eff_i[3:0]]);
  back_target_free :
  assert property (chol_bk_want && !chol_fwd_want |-> !chol_x_block[chol_bk_eff_i[3:0]]);

  // back multiplier is the fetch queue head of the grant cycle
  back_multiplier_of_grant :
  assert property (chol_bk_issue |=> chol_en_bmult == $past(chol_pf_mult));

  // load pick kept a stage ahead agrees with the op at the output
  load_pick_of_output :
  assert property (chol_out_load_bit == {32{chol_out_kind == 2'd0}});

endmodule

bind ust_chol_issue ust_chol_issue_checker u_issue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chol_start(chol_start),
    .chol_l(chol_l),
    .chol_land_soon(chol_land_soon),
    .chol_soon_row(chol_soon_row),
    .chol_soon_target(chol_soon_target),
    .chol_fwd_wait(chol_fwd_wait),
    .chol_fwd_wait_k(chol_fwd_wait_k),
    .chol_fwd_wait_i(chol_fwd_wait_i),
    .chol_fwd_new(chol_fwd_new),
    .chol_fwd_want(chol_fwd_want),
    .chol_fwd_issue(chol_fwd_issue),
    .chol_op_first(chol_op_first),
    .chol_fwd_eff_k(chol_fwd_eff_k),
    .chol_fwd_eff_i(chol_fwd_eff_i),
    .chol_a_block(16'(chol_a_block)),
    .chol_bk_want(chol_bk_want),
    .chol_bk_issue(chol_bk_issue),
    .chol_bk_eff_i(chol_bk_eff_i),
    .chol_x_block(16'(chol_x_hard | chol_x_wait)),
    .chol_pf_mult(chol_pf_mult),
    .chol_en_bmult(chol_en_bmult),
    .chol_out_kind(chol_out_kind),
    .chol_out_load_bit(chol_out_load_bit)
);

module ust_chol_trace_checker (
    input logic clk,
    input logic rst_n,
    input logic chol_start,
    input logic chol_busy,
    input logic [4:0] chol_l,
    input logic chol_bd_valid,
    input logic [4:0] chol_bd_row,
    input logic eng_retire
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // diagonals credited to this probe since its start
  logic [4:0] bd_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_expect <= '0;
    end else if (chol_start) begin
      bd_expect <= '0;
    end else if (chol_bd_valid) begin
      bd_expect <= bd_expect + 5'd1;
    end
  end

  diagonal_not_at_start :
  assert property (chol_start |-> !chol_bd_valid);
  diagonal_in_order :
  assert property (chol_bd_valid |-> chol_busy && chol_bd_row == bd_expect && bd_expect < chol_l);
  every_diagonal_credited :
  assert property (eng_retire |-> bd_expect == chol_l);

endmodule

bind ust_chol_engine ust_chol_trace_checker u_trace_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chol_start(chol_start),
    .chol_busy(chol_busy),
    .chol_l(chol_l),
    .chol_bd_valid(chol_bd_valid),
    .chol_bd_row(chol_bd_row),
    .eng_retire(eng_retire)
);
