module ust_user_chk (
    input logic clk,
    input logic rst_n,
    input logic ctl_user_start,
    input logic user_done,
    input logic [6:0] mac_hv_rows,
    input logic user_mem_req,
    input logic [2:0] user_mem_region,
    input logic user_mem_buf,
    input logic user_mem_col,
    input logic [5:0] user_mem_major,
    input logic [5:0] user_mem_minor,
    input logic mac_t_req,
    input logic chol_d_req,
    input logic [2:0] acc_state,
    input logic [2:0] prog_state,
    input logic take,
    input logic prog_issue,
    input logic ins_writes,
    input logic [7:0] ins_pd,
    input logic [255:0] prog_pending,
    input logic cmul_wb,
    input logic [7:0] cmul_out_dst,
    input logic cadd_wb,
    input logic [7:0] cadd_out_dst,
    input logic rsq_wb,
    input logic [7:0] rsq_out_dst,
    input logic log_wb,
    input logic [7:0] log_out_dst
);

  localparam logic [2:0] RGN_HVS = 3'd4;
  localparam logic [2:0] AC_HOLD = 3'd6;

  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else if (ctl_user_start) active <= 1'b1;
    else if (user_done) active <= 1'b0;
  end

  // commands and results
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_user_start |-> !active && acc_state == 3'd0 && prog_state == 3'd0);
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) user_done |-> active);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) user_done |=> !user_done);

  // HVS reads: whole rows, only once the array has written them
  a_mem_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      user_mem_req |-> user_mem_region == RGN_HVS && !user_mem_buf && !user_mem_col &&
      user_mem_minor == 6'd0);
  a_mem_row_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      user_mem_req |-> {1'b0, user_mem_major} < mac_hv_rows);
  a_mem_in_iteration :
  assert property (@(posedge clk) disable iff (!rst_n) user_mem_req |-> active);

  // T and D are read only from the done cycle to the next start
  a_t_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mac_t_req |-> !active || user_done);
  a_d_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) chol_d_req |-> !active || user_done);

  // group handover
  a_take_hold :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> acc_state == AC_HOLD);
  a_take_drained :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> prog_pending == '0 && !prog_issue);

  // scoreboard
  a_issue_dst_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_issue && ins_writes |-> !prog_pending[ins_pd]);
  a_wb_cmul_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cmul_wb |-> prog_pending[cmul_out_dst]);
  a_wb_cadd_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cadd_wb |-> prog_pending[cadd_out_dst]);
  a_wb_rsq_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rsq_wb |-> prog_pending[rsq_out_dst]);
  a_wb_log_pending :
  assert property (@(posedge clk) disable iff (!rst_n) log_wb |-> prog_pending[log_out_dst]);
  a_wb_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmul_wb && cadd_wb && cmul_out_dst == cadd_out_dst) &&
      !(cmul_wb && rsq_wb && cmul_out_dst == rsq_out_dst) &&
      !(cmul_wb && log_wb && cmul_out_dst == log_out_dst) &&
      !(cadd_wb && rsq_wb && cadd_out_dst == rsq_out_dst) &&
      !(cadd_wb && log_wb && cadd_out_dst == log_out_dst) &&
      !(rsq_wb && log_wb && rsq_out_dst == log_out_dst));

endmodule
