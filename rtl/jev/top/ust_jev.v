module ust_jev (
    clk,
    rst_n,
    irq,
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
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);
  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, of which the top uses a few
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;
  localparam AXI_ADDR_W = 32;
  localparam AXI_ID_W = 4;
  localparam AXI_STRB_W = UST_JEV_AXI_DW / 8;

  input clk;
  input rst_n;
  output irq;

  input [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
  input s_axil_awvalid;
  output s_axil_awready;
  input [AXIL_DATA_W-1:0] s_axil_wdata;
  input [AXIL_DATA_W/8-1:0] s_axil_wstrb;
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

  output [AXI_ID_W-1:0] m_axi_awid;
  output [AXI_ADDR_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [UST_JEV_AXI_DW-1:0] m_axi_wdata;
  output [AXI_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [AXI_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [AXI_ID_W-1:0] m_axi_arid;
  output [AXI_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [UST_JEV_AXI_DW-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  wire rst_core_n;

  // commands and job fields
  wire jctl_cmd_valid;
  wire jdma_cmd_ready;
  wire [2:0] jctl_cmd_op;
  wire [AXI_ADDR_W-1:0] jctl_cmd_addr;
  wire [UST_JEV_DIM_W-1:0] jctl_job_m;
  wire [UST_JEV_DIM_W-1:0] jctl_job_bout;
  wire [UST_JEV_REC_W-1:0] jctl_rec_data;
  wire jdma_cmd_done;
  wire jdma_cmd_err;
  wire [UST_JEV_DESC_W-1:0] jdma_desc_data;
  wire [UST_BF_EXP_W-1:0] jdma_load_emax;
  wire jdma_load_not_psd;
  wire jctl_run_start;
  wire [UST_JEV_SWEEP_W-1:0] jctl_job_sweeps;
  wire [UST_WIDE_W-1:0] jctl_job_tau;
  wire [UST_JEV_DIM_W-1:0] jctl_job_bmax;
  wire [UST_WIDE_W-1:0] jctl_job_frac;

  // column store ports
  wire jdma_mem_we;
  wire [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  wire [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  wire jrot_mem_we;
  wire [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  wire [UST_JEV_SLICE_W-1:0] jrot_mem_data;
  wire jseq_mem_re;
  wire [UST_JEV_MADDR_W-1:0] jseq_mem_addr;
  wire [UST_JEV_SLICE_W-1:0] jmem_rd_data;

  // lane operations
  wire jseq_op_valid;
  wire jseq_op_bubble;
  wire jseq_op_side;
  wire jseq_op_slice;
  wire jseq_op_last;
  wire [UST_JEV_COL_W-1:0] jseq_op_col;
  wire [UST_JEV_PAIR_W-1:0] jseq_op_pair;
  wire [1:0] jseq_op_mode;
  wire [UST_WIDE_W-1:0] jseq_op_cp;
  wire [UST_WIDE_W-1:0] jseq_op_cq;
  wire [UST_CWIDE_W-1:0] jseq_op_s;
  wire jrot_idle;

  // rotation requests and results
  wire jrot_gram_valid;
  wire [UST_JEV_PAIR_W-1:0] jrot_gram_pair;
  wire jrot_gram_pad;
  wire [UST_WIDE_W-1:0] jrot_gram_alpha;
  wire [UST_WIDE_W-1:0] jrot_gram_beta;
  wire [UST_CWIDE_W-1:0] jrot_gram_gamma;
  wire jang_rot_valid;
  wire [UST_JEV_PAIR_W-1:0] jang_rot_pair;
  wire jang_rot_apply;
  wire [UST_WIDE_W-1:0] jang_rot_c;
  wire [UST_CWIDE_W-1:0] jang_rot_s;
  wire [UST_WIDE_W-1:0] jang_rot_ratio;

  // norm pass and ranking
  wire jrot_norm_valid;
  wire [UST_JEV_COL_W-1:0] jrot_norm_col;
  wire [UST_WIDE_W-1:0] jrot_norm_alpha;
  wire [UST_WIDE_W-1:0] jrot_norm_maxpart;
  wire jang_sig_valid;
  wire [UST_JEV_COL_W-1:0] jang_sig_col;
  wire [UST_WIDE_W-1:0] jang_sig_sigma;
  wire [UST_WIDE_W-1:0] jang_sig_inv;
  wire jseq_rank_start;
  wire [UST_JEV_SWEEP_W-1:0] jseq_sweeps_run;
  wire [UST_JEV_ROT_W-1:0] jseq_rotations;
  wire [UST_WIDE_W-1:0] jseq_ratio;
  wire jseq_converged;
  wire jout_done;
  wire [UST_JEV_DIM_W-1:0] jout_bout;
  wire [UST_WIDE_W-1:0] jout_fraction;
  wire jout_rank_deficient;
  wire [UST_JEV_LIST_W-1:0] jout_eig;
  wire [UST_JEV_VEXP_W-1:0] jout_vexp;
  wire [UST_JEV_ORDER_W-1:0] jout_order;
  wire [UST_JEV_LIST_W-1:0] jout_inv;

  // eigenvector stream
  wire jdma_vec_start;
  wire jrot_vec_valid;
  wire [UST_JEV_SLICE_W-1:0] jrot_vec_data;
  wire jdma_vec_credit;

  ust_sync_rst u_sync_rst (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rst_core_n)
  );

  ust_jctl u_jctl (
      .clk(clk),
      .rst_n(rst_core_n),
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

  ust_jdma u_jdma (
      .clk(clk),
      .rst_n(rst_core_n),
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
      .jdma_mem_we(jdma_mem_we),
      .jdma_mem_addr(jdma_mem_addr),
      .jdma_mem_data(jdma_mem_data),
      .jout_eig(jout_eig),
      .jout_vexp(jout_vexp),
      .jdma_vec_start(jdma_vec_start),
      .jrot_vec_valid(jrot_vec_valid),
      .jrot_vec_data(jrot_vec_data),
      .jdma_vec_credit(jdma_vec_credit),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  ust_jmem u_jmem (
      .clk(clk),
      .rst_n(rst_core_n),
      .jdma_mem_we(jdma_mem_we),
      .jdma_mem_addr(jdma_mem_addr),
      .jdma_mem_data(jdma_mem_data),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_mem_data(jrot_mem_data),
      .jseq_mem_re(jseq_mem_re),
      .jseq_mem_addr(jseq_mem_addr),
      .jmem_rd_data(jmem_rd_data)
  );

  ust_jseq u_jseq (
      .clk(clk),
      .rst_n(rst_core_n),
      .jctl_run_start(jctl_run_start),
      .jctl_job_m(jctl_job_m),
      .jctl_job_sweeps(jctl_job_sweeps),
      .jang_rot_valid(jang_rot_valid),
      .jang_rot_pair(jang_rot_pair),
      .jang_rot_apply(jang_rot_apply),
      .jang_rot_c(jang_rot_c),
      .jang_rot_s(jang_rot_s),
      .jang_rot_ratio(jang_rot_ratio),
      .jang_sig_valid(jang_sig_valid),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_idle(jrot_idle),
      .jout_done(jout_done),
      .jout_bout(jout_bout),
      .jout_order(jout_order),
      .jout_inv(jout_inv),
      .jdma_vec_start(jdma_vec_start),
      .jdma_vec_credit(jdma_vec_credit),
      .jseq_mem_re(jseq_mem_re),
      .jseq_mem_addr(jseq_mem_addr),
      .jseq_op_valid(jseq_op_valid),
      .jseq_op_bubble(jseq_op_bubble),
      .jseq_op_side(jseq_op_side),
      .jseq_op_slice(jseq_op_slice),
      .jseq_op_last(jseq_op_last),
      .jseq_op_col(jseq_op_col),
      .jseq_op_pair(jseq_op_pair),
      .jseq_op_mode(jseq_op_mode),
      .jseq_op_cp(jseq_op_cp),
      .jseq_op_cq(jseq_op_cq),
      .jseq_op_s(jseq_op_s),
      .jseq_sweeps_run(jseq_sweeps_run),
      .jseq_rotations(jseq_rotations),
      .jseq_ratio(jseq_ratio),
      .jseq_converged(jseq_converged),
      .jseq_rank_start(jseq_rank_start)
  );

  ust_jrot u_jrot (
      .clk(clk),
      .rst_n(rst_core_n),
      .jctl_job_m(jctl_job_m),
      .jseq_op_valid(jseq_op_valid),
      .jseq_op_bubble(jseq_op_bubble),
      .jseq_op_side(jseq_op_side),
      .jseq_op_slice(jseq_op_slice),
      .jseq_op_last(jseq_op_last),
      .jseq_op_col(jseq_op_col),
      .jseq_op_pair(jseq_op_pair),
      .jseq_op_mode(jseq_op_mode),
      .jseq_op_cp(jseq_op_cp),
      .jseq_op_cq(jseq_op_cq),
      .jseq_op_s(jseq_op_s),
      .jmem_rd_data(jmem_rd_data),
      .jrot_mem_we(jrot_mem_we),
      .jrot_mem_addr(jrot_mem_addr),
      .jrot_mem_data(jrot_mem_data),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_gram_pair(jrot_gram_pair),
      .jrot_gram_pad(jrot_gram_pad),
      .jrot_gram_alpha(jrot_gram_alpha),
      .jrot_gram_beta(jrot_gram_beta),
      .jrot_gram_gamma(jrot_gram_gamma),
      .jrot_norm_valid(jrot_norm_valid),
      .jrot_norm_col(jrot_norm_col),
      .jrot_norm_alpha(jrot_norm_alpha),
      .jrot_norm_maxpart(jrot_norm_maxpart),
      .jrot_vec_valid(jrot_vec_valid),
      .jrot_vec_data(jrot_vec_data),
      .jrot_idle(jrot_idle)
  );

  ust_jang u_jang (
      .clk(clk),
      .rst_n(rst_core_n),
      .jctl_job_tau(jctl_job_tau),
      .jrot_gram_valid(jrot_gram_valid),
      .jrot_gram_pair(jrot_gram_pair),
      .jrot_gram_pad(jrot_gram_pad),
      .jrot_gram_alpha(jrot_gram_alpha),
      .jrot_gram_beta(jrot_gram_beta),
      .jrot_gram_gamma(jrot_gram_gamma),
      .jrot_norm_valid(jrot_norm_valid),
      .jrot_norm_col(jrot_norm_col),
      .jrot_norm_alpha(jrot_norm_alpha),
      .jang_rot_valid(jang_rot_valid),
      .jang_rot_pair(jang_rot_pair),
      .jang_rot_apply(jang_rot_apply),
      .jang_rot_c(jang_rot_c),
      .jang_rot_s(jang_rot_s),
      .jang_rot_ratio(jang_rot_ratio),
      .jang_sig_valid(jang_sig_valid),
      .jang_sig_col(jang_sig_col),
      .jang_sig_sigma(jang_sig_sigma),
      .jang_sig_inv(jang_sig_inv)
  );

  ust_jout u_jout (
      .clk(clk),
      .rst_n(rst_core_n),
      .jctl_run_start(jctl_run_start),
      .jctl_job_m(jctl_job_m),
      .jctl_job_bmax(jctl_job_bmax),
      .jctl_job_frac(jctl_job_frac),
      .jrot_norm_valid(jrot_norm_valid),
      .jrot_norm_col(jrot_norm_col),
      .jrot_norm_maxpart(jrot_norm_maxpart),
      .jang_sig_valid(jang_sig_valid),
      .jang_sig_col(jang_sig_col),
      .jang_sig_sigma(jang_sig_sigma),
      .jang_sig_inv(jang_sig_inv),
      .jseq_rank_start(jseq_rank_start),
      .jout_done(jout_done),
      .jout_bout(jout_bout),
      .jout_fraction(jout_fraction),
      .jout_rank_deficient(jout_rank_deficient),
      .jout_eig(jout_eig),
      .jout_vexp(jout_vexp),
      .jout_order(jout_order),
      .jout_inv(jout_inv)
  );

endmodule
