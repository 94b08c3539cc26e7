module ust_ctl_checker (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    ctl_job_m,
    ctl_job_k,
    ctl_job_l,
    ctl_job_n,
    ctl_job_p,
    ctl_job_iters,
    ctl_user_row0,
    ctl_row_user,
    ctl_layer_user,
    ctl_dma_start,
    ctl_dma_cmd,
    dma_done,
    ctl_mac_start,
    mac_done,
    ctl_user_start,
    user_done,
    ctl_pwr_start,
    pwr_done,
    ctl_pwr_scale_start,
    pwr_scale_done,
    ctl_mem_vexp_clear,
    reg_q_push,
    seq_q_pop,
    q_level,
    q_full,
    q_empty,
    seq_comp_push,
    reg_comp_pop,
    comp_level,
    comp_full,
    comp_empty,
    seq_busy,
    seq_promote,
    seq_fetch_busy,
    ctl_mac_hbuf,
    ctl_dma_buf
);
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"

  input clk;
  input rst_n;
  input [11:0] s_axil_awaddr;
  input s_axil_awvalid;
  input s_axil_awready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  input s_axil_wready;
  input [1:0] s_axil_bresp;
  input s_axil_bvalid;
  input s_axil_bready;
  input [11:0] s_axil_araddr;
  input s_axil_arvalid;
  input s_axil_arready;
  input [31:0] s_axil_rdata;
  input [1:0] s_axil_rresp;
  input s_axil_rvalid;
  input s_axil_rready;
  input irq;
  input [UST_DIM_W-1:0] ctl_job_m;
  input [UST_DIM_W-1:0] ctl_job_k;
  input [UST_DIM_W-1:0] ctl_job_l;
  input [UST_DIM_W-1:0] ctl_job_n;
  input [UST_WIDE_W-1:0] ctl_job_p;
  input [3:0] ctl_job_iters;
  input [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  input [UST_USER_W*UST_N_MAX-1:0] ctl_row_user;
  input [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  input ctl_dma_start;
  input [2:0] ctl_dma_cmd;
  input dma_done;
  input ctl_mac_start;
  input mac_done;
  input ctl_user_start;
  input user_done;
  input ctl_pwr_start;
  input pwr_done;
  input ctl_pwr_scale_start;
  input pwr_scale_done;
  input ctl_mem_vexp_clear;
  input reg_q_push;
  input seq_q_pop;
  input [5:0] q_level;
  input q_full;
  input q_empty;
  input seq_comp_push;
  input reg_comp_pop;
  input [5:0] comp_level;
  input comp_full;
  input comp_empty;
  input seq_busy;
  input seq_promote;
  input seq_fetch_busy;
  input ctl_mac_hbuf;
  input ctl_dma_buf;

  // verilog_format: off
  // register port held closed in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready
      |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready
      |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready
      |=> s_axil_arvalid && $stable(s_axil_araddr));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // one write and one read at a time
  logic aw_open;
  logic w_open;
  logic ar_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) aw_open <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) w_open <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) ar_open <= 1'b0;
    end
  end
  a_aw_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready |-> !aw_open);
  a_w_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready |-> !w_open);
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !ar_open);
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  // descriptor queue and completion fifo
  a_q_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) reg_q_push |-> !q_full);
  a_q_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q_pop |-> !q_empty);
  a_q_level :
  assert property (@(posedge clk) disable iff (!rst_n) q_level <= UST_QUEUE_DEPTH
      && q_full == (q_level == UST_QUEUE_DEPTH) && q_empty == (q_level == 0));
  a_q_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1
      |=> q_level == $past(q_level) + $past(reg_q_push) - $past(seq_q_pop));
  a_comp_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> !comp_full);
  a_comp_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) reg_comp_pop |-> !comp_empty);
  a_comp_level :
  assert property (@(posedge clk) disable iff (!rst_n) comp_level <= UST_COMP_DEPTH
      && comp_full == (comp_level == UST_COMP_DEPTH) && comp_empty == (comp_level == 0));
  a_comp_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1
      |=> comp_level == $past(comp_level) + $past(seq_comp_push) - $past(reg_comp_pop));

  // one command in flight per unit
  logic dma_open;
  logic mac_open;
  logic user_open;
  logic pwr_open;
  logic scale_open;
  logic record_open;
  logic run_dma_open;
  logic context_live;
  logic [1:0] jobs_taken;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_open <= 1'b0;
      mac_open <= 1'b0;
      user_open <= 1'b0;
      pwr_open <= 1'b0;
      scale_open <= 1'b0;
      record_open <= 1'b0;
      run_dma_open <= 1'b0;
      context_live <= 1'b0;
      jobs_taken <= 2'd0;
    end else begin
      if (ctl_dma_start) dma_open <= 1'b1;
      else if (dma_done) dma_open <= 1'b0;
      if (ctl_mac_start) mac_open <= 1'b1;
      else if (mac_done) mac_open <= 1'b0;
      if (ctl_user_start) user_open <= 1'b1;
      else if (user_done) user_open <= 1'b0;
      if (ctl_pwr_start) pwr_open <= 1'b1;
      else if (pwr_done) pwr_open <= 1'b0;
      if (ctl_pwr_scale_start) scale_open <= 1'b1;
      else if (pwr_scale_done) scale_open <= 1'b0;
      if (ctl_dma_start && ctl_dma_cmd == UST_DCMD_RECORD) record_open <= 1'b1;
      else if (dma_done) record_open <= 1'b0;
      if (ctl_dma_start && ctl_dma_cmd != UST_DCMD_DESC && ctl_dma_cmd != UST_DCMD_LOAD_H)
        run_dma_open <= 1'b1;
      else if (dma_done) run_dma_open <= 1'b0;
      if (seq_promote) context_live <= 1'b1;
      else if (seq_comp_push) context_live <= 1'b0;
      jobs_taken <= jobs_taken + seq_q_pop - seq_comp_push;
    end
  end
  a_dma_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_dma_start |-> !dma_open);
  a_mac_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_mac_start |-> !mac_open);
  a_user_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_user_start |-> !user_open);
  a_pwr_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_pwr_start |-> !pwr_open && !scale_open);
  a_scale_single :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_pwr_scale_start |-> !scale_open
      && !pwr_open);
  a_dma_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) dma_done |-> dma_open);
  a_mac_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) mac_done |-> mac_open);
  a_user_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) user_done |-> user_open);
  a_pwr_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_done |-> pwr_open);
  a_scale_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_scale_done |-> scale_open);

  // a tracker clear never lands under a running op
  a_vexp_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_mem_vexp_clear |-> !mac_open
      && !run_dma_open);

  // completion only after the last write response
  a_comp_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> !run_dma_open && !record_open
      && !mac_open && !user_open && !pwr_open && !scale_open);
  a_comp_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> seq_busy);
  a_pop_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q_pop |-> !seq_fetch_busy);

  // one job ahead at most, and its H goes to the buffer the running job does not read
  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_taken <= 2'd2);
  a_promote_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_promote |-> !context_live);
  a_load_h_idle_buf :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_dma_start && ctl_dma_cmd ==
      UST_DCMD_LOAD_H && context_live |-> ctl_dma_buf != ctl_mac_hbuf);
  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_dma_start && ctl_dma_cmd ==
      UST_DCMD_LOAD_H |-> seq_fetch_busy);

  // job context held from the first command to the completion
  a_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n) context_live && !seq_comp_push
      |=> $stable(ctl_job_m) && $stable(ctl_job_k) && $stable(ctl_job_l) && $stable(ctl_job_n)
      && $stable(ctl_job_p) && $stable(ctl_job_iters) && $stable(ctl_user_row0)
      && $stable(ctl_row_user) && $stable(ctl_layer_user) && $stable(ctl_mac_hbuf));

  // verilog_format: on

endmodule
