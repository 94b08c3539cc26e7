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
    input logic [1:0] job_state,
    input logic take0,
    input logic take1,
    input logic [3:0] group_valid,
    input logic fin_go,
    input logic core0_idle,
    input logic core1_idle,
    input logic core0_t_wr,
    input logic core1_t_wr,
    input logic core0_d_wr,
    input logic core1_d_wr,
    input logic acc_two,
    input logic load_done,
    input logic [7:0] load_shift_a,
    input logic [7:0] load_shift_b,
    input logic acc_first,
    input logic [31:0] acc_noise_a,
    input logic [31:0] acc_noise_b
);

  localparam logic [2:0] RGN_HVS = 3'd4;
  localparam logic [2:0] AC_IDLE = 3'd0;
  localparam logic [2:0] AC_HOLD = 3'd6;

  logic active;
  logic shift_a_ok;
  logic shift_b_ok;
  logic noise_a_ok;
  logic noise_b_ok;

  always_comb begin
    shift_a_ok = $signed(load_shift_a) >= -8'sd126 && $signed(load_shift_a) <= 8'sd63;
    shift_b_ok = $signed(load_shift_b) >= -8'sd126 && $signed(load_shift_b) <= 8'sd63;
    noise_a_ok = acc_noise_a[30:23] != 8'd0 && acc_noise_a[30:23] != 8'd255;
    noise_b_ok = acc_noise_b[30:23] != 8'd0 && acc_noise_b[30:23] != 8'd255;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else if (ctl_user_start) active <= 1'b1;
    else if (user_done) active <= 1'b0;
  end

  // commands and results
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_user_start |-> !active && acc_state == AC_IDLE && job_state == 2'd0);
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) user_done |-> active);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) user_done |=> !user_done);
  a_done_all_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      user_done |-> acc_state == AC_IDLE && core0_idle && core1_idle);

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

  // group handover to idle cores
  a_take_hold :
  assert property (@(posedge clk) disable iff (!rst_n) take0 || take1 |-> acc_state == AC_HOLD);
  a_take_split :
  assert property (@(posedge clk) disable iff (!rst_n) take0 && take1 |-> group_valid == 4'b0011);
  a_take0_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take0 |-> core0_idle);
  a_take1_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take1 |-> core1_idle);
  a_fin_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_go |-> !take0 && !take1 && core0_idle && core1_idle);

  // -s_k of each user of the pair, and its scaled noise power, which neither flushes nor saturates
  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> shift_a_ok && (!acc_two || shift_b_ok));
  a_noise_scaled :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_first |-> noise_a_ok && (!acc_two || noise_b_ok));

  // one write port each for T and D
  a_t_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(core0_t_wr && core1_t_wr));
  a_d_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(core0_d_wr && core1_d_wr));

endmodule
