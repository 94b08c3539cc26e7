module ust_ctl (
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
    ctl_job_m,
    ctl_job_k,
    ctl_job_l,
    ctl_job_n,
    ctl_job_p,
    ctl_job_thr,
    ctl_job_iters,
    ctl_job_rounds,
    ctl_user_nrx,
    ctl_user_nstr,
    ctl_user_row0,
    ctl_user_layer0,
    ctl_user_alpha,
    ctl_user_sigma2,
    ctl_layer_user,
    ctl_row_user,
    ctl_phase,
    ctl_dma_rd_start,
    ctl_dma_rd_cmd,
    ctl_dma_rd_addr,
    ctl_dma_rd_buf,
    ctl_dma_rd_rows,
    ctl_dma_rd_cols,
    dma_rd_done,
    dma_rd_err,
    ctl_dma_wr_start,
    ctl_dma_wr_cmd,
    ctl_dma_wr_addr,
    ctl_dma_wr_buf,
    ctl_dma_record,
    ctl_dma_wr_rows,
    ctl_dma_wr_cols,
    dma_wr_done,
    dma_wr_err,
    dma_desc_valid,
    dma_desc_word,
    dma_desc_data,
    ctl_mem_vexp_clear,
    ctl_mem_vexp_buf,
    ctl_mac_start,
    ctl_mac_op,
    ctl_mac_hbuf,
    ctl_mac_vbuf,
    ctl_mac_scale,
    mac_done,
    ctl_user_start,
    ctl_user_iter,
    user_done,
    user_wsr,
    user_guard_fail,
    user_converged,
    user_numeric,
    ctl_pwr_start,
    ctl_pwr_scale_start,
    ctl_pwr_scale_force,
    pwr_done,
    pwr_mu,
    pwr_mu0_infeasible,
    pwr_search_fail,
    pwr_scale_done,
    pwr_scale_run,
    pwr_scale,
    pwr_scale_second,
    pwr_scale_split
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which each module uses a few
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;
  localparam AXIL_STRB_W = 4;
  localparam ADDR_W = 32;
  localparam Q_ADDR_W = 26;
  localparam FIFO_PTR_W = 5;
  localparam TAG_W = 16;
  localparam STW_W = 22;
  localparam COMP_W = TAG_W + STW_W;
  localparam REC_W = UST_REC_WORDS * 32;
  localparam CNT_W = 4;
  localparam NRX_W = 3;
  localparam NSTR_W = 2;
  localparam WORD_W = 7;
  localparam [31:0] BUILD_VALUE = UST_M_MAX + (UST_L_MAX << 8) + (UST_K_MAX << 16) +
      (UST_N_MAX << 24);
  localparam [31:0] BUILD2_VALUE = UST_LANES + ((UST_AXI_DW / 8) << 8) + ({24'd0, UST_BUILD_ID} << 16);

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
  output [UST_DIM_W-1:0] ctl_job_m;
  output [UST_DIM_W-1:0] ctl_job_k;
  output [UST_DIM_W-1:0] ctl_job_l;
  output [UST_DIM_W-1:0] ctl_job_n;
  output [UST_WIDE_W-1:0] ctl_job_p;
  output [UST_WIDE_W-1:0] ctl_job_thr;
  output [CNT_W-1:0] ctl_job_iters;
  output [CNT_W-1:0] ctl_job_rounds;
  output [NRX_W*UST_K_MAX-1:0] ctl_user_nrx;
  output [NSTR_W*UST_K_MAX-1:0] ctl_user_nstr;
  output [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  output [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  output [UST_WIDE_W*UST_K_MAX-1:0] ctl_user_alpha;
  output [UST_WIDE_W*UST_K_MAX-1:0] ctl_user_sigma2;
  output [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  output [UST_USER_W*UST_N_MAX-1:0] ctl_row_user;
  output [3:0] ctl_phase;
  output ctl_dma_rd_start;
  output [2:0] ctl_dma_rd_cmd;
  output [ADDR_W-1:0] ctl_dma_rd_addr;
  output ctl_dma_rd_buf;
  output [UST_DIM_W-1:0] ctl_dma_rd_rows;
  output [UST_DIM_W-1:0] ctl_dma_rd_cols;
  input dma_rd_done;
  input dma_rd_err;
  output ctl_dma_wr_start;
  output [2:0] ctl_dma_wr_cmd;
  output [ADDR_W-1:0] ctl_dma_wr_addr;
  output ctl_dma_wr_buf;
  output [REC_W-1:0] ctl_dma_record;
  output [UST_DIM_W-1:0] ctl_dma_wr_rows;
  output [UST_DIM_W-1:0] ctl_dma_wr_cols;
  input dma_wr_done;
  input dma_wr_err;
  input dma_desc_valid;
  input [WORD_W-1:0] dma_desc_word;
  input [UST_WIDE_W-1:0] dma_desc_data;
  output ctl_mem_vexp_clear;
  output ctl_mem_vexp_buf;
  output ctl_mac_start;
  output [2:0] ctl_mac_op;
  output ctl_mac_hbuf;
  output ctl_mac_vbuf;
  output [UST_WIDE_W-1:0] ctl_mac_scale;
  input mac_done;
  output ctl_user_start;
  output [UST_ITER_W-1:0] ctl_user_iter;
  input user_done;
  input [UST_WIDE_W-1:0] user_wsr;
  input user_guard_fail;
  input user_converged;
  input user_numeric;
  output ctl_pwr_start;
  output ctl_pwr_scale_start;
  output ctl_pwr_scale_force;
  input pwr_done;
  input [UST_WIDE_W-1:0] pwr_mu;
  input pwr_mu0_infeasible;
  input pwr_search_fail;
  input pwr_scale_done;
  input pwr_scale_run;
  input [UST_WIDE_W-1:0] pwr_scale;
  input [UST_WIDE_W-1:0] pwr_scale_second;
  input pwr_scale_split;

  wire reg_enable;
  wire reg_q_push;
  wire [Q_ADDR_W-1:0] reg_q_addr;
  wire reg_comp_pop;
  wire seq_q_pop;
  wire seq_comp_push;
  wire [COMP_W-1:0] seq_comp_data;
  wire seq_busy;
  wire seq_check_start;
  wire seq_promote;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire seq_fetch_busy;
  /* verilator lint_on UNUSEDSIGNAL */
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
  wire desc_check_done;
  wire [7:0] desc_reason;
  wire [TAG_W-1:0] desc_tag;
  wire desc_warm;
  wire [ADDR_W-1:0] desc_h_addr;
  wire [UST_DIM_W-1:0] desc_load_m;
  wire [UST_DIM_W-1:0] desc_load_n;
  wire [ADDR_W-1:0] desc_vin_addr;
  wire [ADDR_W-1:0] desc_vout_addr;
  wire [ADDR_W-1:0] desc_rec_addr;
  wire desc_rec_aligned;
  wire desc_thr_set;

  ust_ctl_regs #(
      .Q_LEVEL_W(FIFO_PTR_W + 1),
      .STW_W(STW_W),
      .ID_VALUE(UST_ID_VALUE),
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
      .DEPTH(UST_QUEUE_DEPTH),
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
      .DEPTH(UST_COMP_DEPTH),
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

  ust_ctl_desc u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .dma_desc_valid(dma_desc_valid),
      .dma_desc_word(dma_desc_word),
      .dma_desc_data(dma_desc_data),
      .seq_check_start(seq_check_start),
      .seq_promote(seq_promote),
      .desc_check_done(desc_check_done),
      .desc_reason(desc_reason),
      .desc_tag(desc_tag),
      .desc_warm(desc_warm),
      .desc_h_addr(desc_h_addr),
      .desc_load_m(desc_load_m),
      .desc_load_n(desc_load_n),
      .desc_vin_addr(desc_vin_addr),
      .desc_vout_addr(desc_vout_addr),
      .desc_rec_addr(desc_rec_addr),
      .desc_rec_aligned(desc_rec_aligned),
      .desc_thr_set(desc_thr_set),
      .ctl_job_m(ctl_job_m),
      .ctl_job_k(ctl_job_k),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(ctl_job_n),
      .ctl_job_p(ctl_job_p),
      .ctl_job_thr(ctl_job_thr),
      .ctl_job_iters(ctl_job_iters),
      .ctl_job_rounds(ctl_job_rounds),
      .ctl_user_nrx(ctl_user_nrx),
      .ctl_user_nstr(ctl_user_nstr),
      .ctl_user_row0(ctl_user_row0),
      .ctl_user_layer0(ctl_user_layer0),
      .ctl_user_alpha(ctl_user_alpha),
      .ctl_user_sigma2(ctl_user_sigma2),
      .ctl_layer_user(ctl_layer_user),
      .ctl_row_user(ctl_row_user)
  );

  ust_ctl_seq u_seq (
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
      .seq_check_start(seq_check_start),
      .seq_promote(seq_promote),
      .seq_fetch_busy(seq_fetch_busy),
      .desc_check_done(desc_check_done),
      .desc_reason(desc_reason),
      .desc_tag(desc_tag),
      .desc_warm(desc_warm),
      .desc_h_addr(desc_h_addr),
      .desc_load_m(desc_load_m),
      .desc_load_n(desc_load_n),
      .desc_vin_addr(desc_vin_addr),
      .desc_vout_addr(desc_vout_addr),
      .desc_rec_addr(desc_rec_addr),
      .desc_rec_aligned(desc_rec_aligned),
      .desc_thr_set(desc_thr_set),
      .ctl_job_iters(ctl_job_iters),
      .ctl_phase(ctl_phase),
      .ctl_dma_rd_start(ctl_dma_rd_start),
      .ctl_dma_rd_cmd(ctl_dma_rd_cmd),
      .ctl_dma_rd_addr(ctl_dma_rd_addr),
      .ctl_dma_rd_buf(ctl_dma_rd_buf),
      .ctl_dma_rd_rows(ctl_dma_rd_rows),
      .ctl_dma_rd_cols(ctl_dma_rd_cols),
      .ctl_dma_wr_start(ctl_dma_wr_start),
      .ctl_dma_wr_cmd(ctl_dma_wr_cmd),
      .ctl_dma_wr_addr(ctl_dma_wr_addr),
      .ctl_dma_wr_buf(ctl_dma_wr_buf),
      .ctl_dma_record(ctl_dma_record),
      .ctl_dma_wr_rows(ctl_dma_wr_rows),
      .ctl_dma_wr_cols(ctl_dma_wr_cols),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(ctl_job_l),
      .dma_rd_done(dma_rd_done),
      .dma_rd_err(dma_rd_err),
      .dma_wr_done(dma_wr_done),
      .dma_wr_err(dma_wr_err),
      .ctl_mem_vexp_clear(ctl_mem_vexp_clear),
      .ctl_mem_vexp_buf(ctl_mem_vexp_buf),
      .ctl_mac_start(ctl_mac_start),
      .ctl_mac_op(ctl_mac_op),
      .ctl_mac_hbuf(ctl_mac_hbuf),
      .ctl_mac_vbuf(ctl_mac_vbuf),
      .ctl_mac_scale(ctl_mac_scale),
      .mac_done(mac_done),
      .ctl_user_start(ctl_user_start),
      .ctl_user_iter(ctl_user_iter),
      .user_done(user_done),
      .user_wsr(user_wsr),
      .user_guard_fail(user_guard_fail),
      .user_converged(user_converged),
      .user_numeric(user_numeric),
      .ctl_pwr_start(ctl_pwr_start),
      .ctl_pwr_scale_start(ctl_pwr_scale_start),
      .ctl_pwr_scale_force(ctl_pwr_scale_force),
      .pwr_done(pwr_done),
      .pwr_mu(pwr_mu),
      .pwr_mu0_infeasible(pwr_mu0_infeasible),
      .pwr_search_fail(pwr_search_fail),
      .pwr_scale_done(pwr_scale_done),
      .pwr_scale_run(pwr_scale_run),
      .pwr_scale(pwr_scale),
      .pwr_scale_second(pwr_scale_second),
      .pwr_scale_split(pwr_scale_split)
  );

endmodule
