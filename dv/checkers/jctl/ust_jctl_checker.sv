module ust_jctl_checker (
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
    jctl_cmd_valid,
    jdma_cmd_ready,
    jctl_cmd_op,
    jctl_cmd_addr,
    jdma_cmd_done,
    jctl_run_start,
    jout_done,
    reg_q_push,
    reg_q_addr,
    seq_q_pop,
    q_head,
    q_level,
    q_full,
    q_empty,
    seq_comp_push,
    reg_comp_pop,
    comp_level,
    comp_full,
    comp_empty,
    seq_busy
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  localparam Q_ADDR_W = 26;
  localparam DEPTH = UST_JEV_QUEUE_DEPTH;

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
  input jctl_cmd_valid;
  input jdma_cmd_ready;
  input [2:0] jctl_cmd_op;
  input [31:0] jctl_cmd_addr;
  input jdma_cmd_done;
  input jctl_run_start;
  input jout_done;
  input reg_q_push;
  input [Q_ADDR_W-1:0] reg_q_addr;
  input seq_q_pop;
  input [Q_ADDR_W-1:0] q_head;
  input [4:0] q_level;
  input q_full;
  input q_empty;
  input seq_comp_push;
  input reg_comp_pop;
  input [4:0] comp_level;
  input comp_full;
  input comp_empty;
  input seq_busy;

  // verilog_format: off
  // register port held closed in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // responses held until taken, payload stable
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

  // queue and completion fifo levels, and nothing pushed full or popped empty
  a_q_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) reg_q_push |-> !q_full);
  a_q_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q_pop |-> !q_empty);
  a_q_level :
  assert property (@(posedge clk) disable iff (!rst_n) q_level <= DEPTH
      && q_full == (q_level == DEPTH) && q_empty == (q_level == 0));
  a_comp_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> !comp_full);
  a_comp_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) reg_comp_pop |-> !comp_empty);
  a_comp_level :
  assert property (@(posedge clk) disable iff (!rst_n) comp_level <= UST_JEV_COMP_DEPTH
      && comp_full == (comp_level == UST_JEV_COMP_DEPTH) && comp_empty == (comp_level == 0));

  // shadow of the queue: every entry is taken once, in push order, and fetched from its address
  logic [Q_ADDR_W-1:0] queue_model[DEPTH];
  logic [3:0] queue_rd;
  logic [4:0] queue_count;
  logic taken;
  logic [Q_ADDR_W-1:0] taken_addr;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd <= '0;
      queue_count <= '0;
      taken <= 1'b0;
    end else begin
      if (reg_q_push) queue_model[queue_rd+queue_count[3:0]] <= reg_q_addr;
      if (seq_q_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + reg_q_push - seq_q_pop;
      taken <= seq_q_pop;
      taken_addr <= queue_model[queue_rd];
    end
  end
  a_q_shadow_level :
  assert property (@(posedge clk) disable iff (!rst_n) q_level == queue_count);
  a_q_order :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q_pop
      |-> queue_count != 0 && q_head == queue_model[queue_rd]);
  a_q_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> jctl_cmd_valid
      && jctl_cmd_op == UST_JCMD_DESC && jctl_cmd_addr == {taken_addr, 6'd0});

  // one job at a time, retired once, with one command and one core run in flight at most
  logic job_open;
  logic cmd_open;
  logic run_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      cmd_open <= 1'b0;
      run_open <= 1'b0;
    end else begin
      if (seq_q_pop) job_open <= 1'b1;
      else if (seq_comp_push) job_open <= 1'b0;
      if (jctl_cmd_valid && jdma_cmd_ready) cmd_open <= 1'b1;
      else if (jdma_cmd_done) cmd_open <= 1'b0;
      if (jctl_run_start) run_open <= 1'b1;
      else if (jout_done) run_open <= 1'b0;
    end
  end
  a_single :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q_pop |-> !job_open);
  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> job_open);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy == job_open);
  a_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) jctl_cmd_valid |-> !cmd_open);
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) jctl_cmd_valid && !jdma_cmd_ready
      |=> jctl_cmd_valid && $stable(jctl_cmd_op) && $stable(jctl_cmd_addr));
  a_retire_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comp_push |-> !cmd_open && !run_open);
  a_run_single :
  assert property (@(posedge clk) disable iff (!rst_n) jctl_run_start |-> !run_open && !cmd_open);
  // verilog_format: on

endmodule
