module tb_jdma (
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
    m_axi_rready,
    jdma_mem_we,
    jdma_mem_addr,
    jdma_mem_data,
    jctl_run_start,
    jctl_job_m,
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
    jout_rank_deficient,
    jout_eig,
    jout_vexp,
    jdma_vec_start,
    jrot_vec_valid,
    jrot_vec_data,
    jdma_vec_credit
);
  `include "ust_fmt.vh"
  `include "ust_jev.vh"

  input clk;
  input rst_n;
  output irq;
  input [11:0] s_axil_awaddr;
  input [2:0] s_axil_awprot;
  input s_axil_awvalid;
  output s_axil_awready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  input s_axil_wvalid;
  output s_axil_wready;
  output [1:0] s_axil_bresp;
  output s_axil_bvalid;
  input s_axil_bready;
  input [11:0] s_axil_araddr;
  input [2:0] s_axil_arprot;
  input s_axil_arvalid;
  output s_axil_arready;
  output [31:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output s_axil_rvalid;
  input s_axil_rready;
  output [3:0] m_axi_awid;
  output [31:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [255:0] m_axi_wdata;
  output [31:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [3:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [3:0] m_axi_arid;
  output [31:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [3:0] m_axi_rid;
  input [255:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;
  output jdma_mem_we;
  output [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  output [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  output jctl_run_start;
  output [UST_JEV_DIM_W-1:0] jctl_job_m;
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
  input [UST_JEV_LIST_W-1:0] jout_eig;
  input [UST_JEV_VEXP_W-1:0] jout_vexp;
  output jdma_vec_start;
  input jrot_vec_valid;
  input [UST_JEV_SLICE_W-1:0] jrot_vec_data;
  output jdma_vec_credit;

  wire jctl_cmd_valid;
  wire jdma_cmd_ready;
  wire [2:0] jctl_cmd_op;
  wire [31:0] jctl_cmd_addr;
  wire [UST_JEV_DIM_W-1:0] jctl_job_bout;
  wire [UST_JEV_REC_W-1:0] jctl_rec_data;
  wire jdma_cmd_done;
  wire jdma_cmd_err;
  wire [UST_JEV_DESC_W-1:0] jdma_desc_data;
  wire [UST_BF_EXP_W-1:0] jdma_load_emax;
  wire jdma_load_not_psd;

  ust_jctl u_jctl (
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
      .rst_n(rst_n),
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

endmodule
