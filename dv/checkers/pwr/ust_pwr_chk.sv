module ust_pwr_chk (
    input logic clk,
    input logic rst_n,
    input logic ctl_pwr_start,
    input logic ctl_pwr_scale_start,
    input logic pwr_done,
    input logic pwr_scale_done,
    input logic pwr_scale_run,
    input logic [31:0] pwr_scale,
    input logic pwr_scale_split,
    input logic pwr_chol_start,
    input logic [1:0] pwr_chol_slot,
    input logic chol_ready,
    input logic chol_done,
    input logic [1:0] chol_done_slot,
    input logic pwr_inc_valid,
    input logic [1:0] pwr_inc,
    input logic [3:0] pwr_state,
    input logic op_issue,
    input logic op_quiet,
    input logic p16_ready,
    input logic mul_ret,
    input logic add_ret,
    input logic rsq_ret,
    input logic mul_ret_fresh,
    input logic add_ret_fresh,
    input logic rsq_ret_fresh,
    input logic ev_finish,
    input logic [1:0] ev_slot,
    input logic placing,
    input logic span_of_bracket
);

  `include "ust_fmt.vh"

  localparam int EV_LAT = UST_MUL_LAT + UST_ADD_LAT + 1;

  logic search_active;
  logic scale_active;
  logic [3:0] slot_busy;
  logic [3:0] slot_evaluating;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_active <= 1'b0;
      scale_active <= 1'b0;
      slot_busy <= 4'd0;
      slot_evaluating <= 4'd0;
    end else begin
      if (ctl_pwr_start) search_active <= 1'b1;
      else if (pwr_done) search_active <= 1'b0;
      if (ctl_pwr_scale_start) scale_active <= 1'b1;
      else if (pwr_scale_done) scale_active <= 1'b0;
      for (int slot = 0; slot < 4; slot++) begin
        if (pwr_chol_start && pwr_chol_slot == 2'(slot)) slot_busy[slot] <= 1'b1;
        else if (chol_done && chol_done_slot == 2'(slot)) slot_busy[slot] <= 1'b0;
        if (chol_done && chol_done_slot == 2'(slot)) slot_evaluating[slot] <= 1'b1;
        else if (ev_finish && ev_slot == 2'(slot)) slot_evaluating[slot] <= 1'b0;
      end
    end
  end

  // commands
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_pwr_start || ctl_pwr_scale_start) |-> (pwr_state == 4'd0 && !search_active &&
      !scale_active));
  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_pwr_start && ctl_pwr_scale_start));
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_done |-> search_active);
  a_scale_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_scale_done |-> scale_active);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_done |=> !pwr_done);
  a_scale_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_scale_done |=> !pwr_scale_done);

  // a second pass follows a first one, and the first factor is a positive power of two
  a_split_with_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_scale_done && pwr_scale_split |-> pwr_scale_run);
  a_split_power_of_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_scale_done && pwr_scale_split |-> !pwr_scale[31] && pwr_scale[22:0] == 23'd0 &&
      pwr_scale[30:23] != 8'd0 && pwr_scale[30:23] != 8'hff);

  // probe handshake and slot ownership
  a_probe_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_chol_start |-> chol_ready);
  a_probe_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_chol_start |-> search_active);
  a_probe_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_chol_start |-> !slot_busy[pwr_chol_slot]);
  a_probe_not_incumbent :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_chol_start && pwr_inc_valid |-> pwr_chol_slot != pwr_inc);
  a_done_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) chol_done |-> slot_busy[chol_done_slot]);
  a_search_done_idle_slots :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_done |-> slot_busy == 4'd0);


  // bound and scale operations run only inside a command, and none is left over for the next one
  a_op_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> search_active || scale_active);
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_pwr_start || ctl_pwr_scale_start) |-> op_quiet);
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (pwr_done || pwr_scale_done) |-> op_quiet);
  a_mul_return_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) mul_ret |-> mul_ret_fresh);
  a_add_return_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) add_ret |-> add_ret_fresh);
  a_rsq_return_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rsq_ret |-> rsq_ret_fresh);

  // every probe is evaluated once at a fixed latency, after 2^16 P is known, and its slot is not
  // reused until then
  a_eval_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) chol_done |-> ##EV_LAT ev_finish);
  a_eval_of_done :
  assert property (@(posedge clk) disable iff (!rst_n) ev_finish |-> $past(
      chol_done, EV_LAT
  ) && ev_slot == $past(
      chol_done_slot, EV_LAT
  ));
  a_eval_p16_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ev_finish |-> p16_ready);
  a_probe_slot_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_chol_start |-> !slot_evaluating[pwr_chol_slot]);

  // the split that places a round's probes is that of the bracket as it stands
  a_place_span :
  assert property (@(posedge clk) disable iff (!rst_n) placing |-> span_of_bracket);

endmodule
