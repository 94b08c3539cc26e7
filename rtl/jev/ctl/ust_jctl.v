module ust_jctl (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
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
    s_axil_arprot,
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
    jctl_job_m,
    jctl_job_bout,
    jctl_rec_data,
    jdma_cmd_done,
    jdma_cmd_err,
    jdma_desc_data,
    jdma_load_emax,
    jdma_load_not_psd,
    jctl_run_start,
    jctl_job_sweeps,
    jctl_job_tau,
    jctl_job_bmax,
    jctl_job_frac,
    jseq_sweeps_run,
    jseq_rotations,
    jseq_ratio,
    jseq_converged,
    jout_done,
    jout_bout,
    jout_fraction,
    jout_rank_deficient
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;
  localparam AXIL_STRB_W = 4;
  localparam ADDR_W = 32;
  localparam Q_ADDR_W = 26;
  localparam FIFO_PTR_W = 4;
  localparam TAG_W = 16;
  localparam STW_W = 20;
  localparam COMP_W = TAG_W + STW_W;
  localparam [31:0] BUILD_VALUE = UST_JEV_M_MAX + (UST_JEV_LANES << 8) + ((UST_JEV_AXI_DW / 8) << 16) +
      (UST_JEV_QUEUE_DEPTH << 24);
  localparam [31:0] BUILD2_VALUE = UST_JEV_COMP_DEPTH + ({24'd0, UST_JEV_BUILD_ID} << 8);

  input clk;
  input rst_n;
  input [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
  input s_axil_awvalid;
  output s_axil_awready;
  input [AXIL_DATA_W-1:0] s_axil_wdata;
  input [AXIL_STRB_W-1:0] s_axil_wstrb;
  input s_axil_wvalid;
  output s_axil_wready;
  output [1:0] s_axil_bresp;
  output s_axil_bvalid;
  input s_axil_bready;
  input [AXIL_ADDR_W-1:0] s_axil_araddr;
  input [2:0] s_axil_arprot;
  input s_axil_arvalid;
  output s_axil_arready;
  output [AXIL_DATA_W-1:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output s_axil_rvalid;
  input s_axil_rready;
  output irq;
  output jctl_cmd_valid;
  input jdma_cmd_ready;
  output [2:0] jctl_cmd_op;
  output [ADDR_W-1:0] jctl_cmd_addr;
  output [UST_JEV_DIM_W-1:0] jctl_job_m;
  output [UST_JEV_DIM_W-1:0] jctl_job_bout;
  output [UST_JEV_REC_W-1:0] jctl_rec_data;
  input jdma_cmd_done;
  input jdma_cmd_err;
  input [UST_JEV_DESC_W-1:0] jdma_desc_data;
  input [UST_BF_EXP_W-1:0] jdma_load_emax;
  input jdma_load_not_psd;
  output jctl_run_start;
  output [UST_JEV_SWEEP_W-1:0] jctl_job_sweeps;
  output [UST_WIDE_W-1:0] jctl_job_tau;
  output [UST_JEV_DIM_W-1:0] jctl_job_bmax;
  output [UST_WIDE_W-1:0] jctl_job_frac;
  input [UST_JEV_SWEEP_W-1:0] jseq_sweeps_run;
  input [UST_JEV_ROT_W-1:0] jseq_rotations;
  input [UST_WIDE_W-1:0] jseq_ratio;
  input jseq_converged;
  input jout_done;
  input [UST_JEV_DIM_W-1:0] jout_bout;
  input [UST_WIDE_W-1:0] jout_fraction;
  input jout_rank_deficient;

  wire reg_enable;
  wire reg_q_push;
  wire [Q_ADDR_W-1:0] reg_q_addr;
  wire reg_comp_pop;
  wire seq_q_pop;
  wire seq_comp_push;
  wire [COMP_W-1:0] seq_comp_data;
  wire seq_busy;
  wire [Q_ADDR_W-1:0] q_head;
  wire [FIFO_PTR_W:0] q_level;
  wire q_full;
  wire q_empty;
  wire [COMP_W-1:0] comp_head;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIFO_PTR_W:0] comp_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire comp_full;
  wire comp_empty;

  ust_ctl_regs #(
      .Q_LEVEL_W(FIFO_PTR_W + 1),
      .STW_W(STW_W),
      .ID_VALUE(UST_JEV_ID_VALUE),
      .BUILD_VALUE(BUILD_VALUE),
      .BUILD2_VALUE(BUILD2_VALUE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .reg_enable(reg_enable),
      .reg_q_push(reg_q_push),
      .reg_q_addr(reg_q_addr),
      .reg_comp_pop(reg_comp_pop),
      .seq_busy(seq_busy),
      .seq_comp_push(seq_comp_push),
      .q_level(q_level),
      .q_full(q_full),
      .q_empty(q_empty),
      .comp_head(comp_head),
      .comp_empty(comp_empty)
  );

  // descriptor queue
  ust_ctl_fifo #(
      .WIDTH(Q_ADDR_W),
      .DEPTH(UST_JEV_QUEUE_DEPTH),
      .PTR_W(FIFO_PTR_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(reg_q_push),
      .push_data(reg_q_addr),
      .pop(seq_q_pop),
      .head(q_head),
      .level(q_level),
      .full(q_full),
      .empty(q_empty)
  );

  // completion fifo
  ust_ctl_fifo #(
      .WIDTH(COMP_W),
      .DEPTH(UST_JEV_COMP_DEPTH),
      .PTR_W(FIFO_PTR_W)
  ) u_comp (
      .clk(clk),
      .rst_n(rst_n),
      .push(seq_comp_push),
      .push_data(seq_comp_data),
      .pop(reg_comp_pop),
      .head(comp_head),
      .level(comp_level),
      .full(comp_full),
      .empty(comp_empty)
  );

  ust_jctl_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .reg_enable(reg_enable),
      .q_empty(q_empty),
      .q_head(q_head),
      .seq_q_pop(seq_q_pop),
      .comp_full(comp_full),
      .seq_comp_push(seq_comp_push),
      .seq_comp_data(seq_comp_data),
      .seq_busy(seq_busy),
      .jctl_cmd_valid(jctl_cmd_valid),
      .jdma_cmd_ready(jdma_cmd_ready),
      .jctl_cmd_op(jctl_cmd_op),
      .jctl_cmd_addr(jctl_cmd_addr),
      .jctl_job_m(jctl_job_m),
      .jctl_job_bout(jctl_job_bout),
      .jctl_rec_data(jctl_rec_data),
      .jdma_cmd_done(jdma_cmd_done),
      .jdma_cmd_err(jdma_cmd_err),
      .jdma_desc_data(jdma_desc_data),
      .jdma_load_emax(jdma_load_emax),
      .jdma_load_not_psd(jdma_load_not_psd),
      .jctl_run_start(jctl_run_start),
      .jctl_job_sweeps(jctl_job_sweeps),
      .jctl_job_tau(jctl_job_tau),
      .jctl_job_bmax(jctl_job_bmax),
      .jctl_job_frac(jctl_job_frac),
      .jseq_sweeps_run(jseq_sweeps_run),
      .jseq_rotations(jseq_rotations),
      .jseq_ratio(jseq_ratio),
      .jseq_converged(jseq_converged),
      .jout_done(jout_done),
      .jout_bout(jout_bout),
      .jout_fraction(jout_fraction),
      .jout_rank_deficient(jout_rank_deficient)
  );

endmodule
