module ust_top (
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
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  `include "ust_ops.vh"
  `include "ust_regs.vh"

  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;
  localparam AXI_ADDR_W = 32;
  localparam AXI_ID_W = 4;
  localparam AXI_STRB_W = UST_AXI_DW / 8;
  localparam VEC_W = UST_CWIDE_W * UST_LANES;
  localparam VEXP_W = UST_EXP_W * UST_L_MAX;
  localparam REC_W = UST_REC_WORDS * UST_WIDE_W;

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
  output [UST_AXI_DW-1:0] m_axi_wdata;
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
  input [UST_AXI_DW-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  wire rst_core_n;

  // job context
  wire [UST_DIM_W-1:0] ctl_job_m;
  wire [UST_DIM_W-1:0] ctl_job_k;
  wire [UST_DIM_W-1:0] ctl_job_l;
  wire [UST_DIM_W-1:0] ctl_job_n;
  wire [UST_WIDE_W-1:0] ctl_job_p;
  wire [UST_WIDE_W-1:0] ctl_job_thr;
  // the sequencer alone reads the iteration limit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_ITER_W-1:0] ctl_job_iters;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UST_ITER_W-1:0] ctl_job_rounds;
  wire [3*UST_K_MAX-1:0] ctl_user_nrx;
  wire [2*UST_K_MAX-1:0] ctl_user_nstr;
  wire [UST_DIM_W*UST_K_MAX-1:0] ctl_user_row0;
  wire [UST_DIM_W*UST_K_MAX-1:0] ctl_user_layer0;
  wire [UST_WIDE_W*UST_K_MAX-1:0] ctl_user_alpha;
  wire [UST_WIDE_W*UST_K_MAX-1:0] ctl_user_sigma2;
  wire [UST_USER_W*UST_L_MAX-1:0] ctl_layer_user;
  // no unit of this build needs the row map yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UST_USER_W*UST_N_MAX-1:0] ctl_row_user;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] ctl_phase;

  // dma commands
  wire ctl_dma_rd_start;
  wire [2:0] ctl_dma_rd_cmd;
  wire [AXI_ADDR_W-1:0] ctl_dma_rd_addr;
  wire ctl_dma_rd_buf;
  wire [UST_DIM_W-1:0] ctl_dma_rd_rows;
  wire [UST_DIM_W-1:0] ctl_dma_rd_cols;
  wire dma_rd_done;
  wire dma_rd_err;
  wire ctl_dma_wr_start;
  wire [2:0] ctl_dma_wr_cmd;
  wire [AXI_ADDR_W-1:0] ctl_dma_wr_addr;
  wire ctl_dma_wr_buf;
  wire [REC_W-1:0] ctl_dma_record;
  wire [UST_DIM_W-1:0] ctl_dma_wr_rows;
  wire [UST_DIM_W-1:0] ctl_dma_wr_cols;
  wire dma_wr_done;
  wire dma_wr_err;
  wire dma_desc_valid;
  wire [6:0] dma_desc_word;
  wire [UST_WIDE_W-1:0] dma_desc_data;

  // array commands
  wire ctl_mac_start;
  wire [2:0] ctl_mac_op;
  wire ctl_mac_hbuf;
  wire ctl_mac_vbuf;
  wire [UST_WIDE_W-1:0] ctl_mac_scale;
  wire mac_done;
  wire [UST_XWIDE_W-1:0] mac_pv;
  wire [UST_DIM_W-1:0] mac_hv_rows;

  // user unit
  wire ctl_user_start;
  wire [UST_ITER_W-1:0] ctl_user_iter;
  wire user_done;
  wire [UST_WIDE_W-1:0] user_wsr;
  wire user_guard_fail;
  wire user_converged;
  wire user_numeric;
  wire mac_t_req;
  wire [UST_LAYER_W-1:0] mac_t_layer;
  wire [1:0] mac_t_col;
  wire [UST_CWIDE_W-1:0] user_t_data;
  wire chol_d_req;
  wire [UST_LAYER_W-1:0] chol_d_row;
  wire [2*UST_CWIDE_W-1:0] user_d_data;

  // search and solver
  wire ctl_pwr_start;
  wire ctl_pwr_scale_start;
  wire ctl_pwr_scale_force;
  wire pwr_done;
  wire [UST_WIDE_W-1:0] pwr_mu;
  wire pwr_mu0_infeasible;
  wire pwr_search_fail;
  wire pwr_scale_done;
  wire pwr_scale_run;
  wire [UST_WIDE_W-1:0] pwr_scale;
  wire [UST_WIDE_W-1:0] pwr_scale_second;
  wire pwr_scale_split;
  wire [9:0] pwr_d_shift;
  wire [UST_SLOT_W-1:0] pwr_x_slot;
  wire pwr_chol_start;
  wire [UST_SLOT_W-1:0] pwr_chol_slot;
  wire [UST_WIDE_W-1:0] pwr_chol_mu;
  wire chol_ready;
  wire chol_done;
  wire [UST_SLOT_W-1:0] chol_done_slot;
  wire [UST_XWIDE_W-1:0] chol_ynorm;
  wire [UST_XWIDE_W-1:0] chol_xnorm;
  wire chol_infeasible;
  wire chol_pivot_fail;
  wire [UST_WIDE_W-1:0] chol_min_diag;
  wire [UST_XWIDE_W-1:0] chol_trace;
  wire [UST_WIDE_W-1:0] chol_max_diag;
  wire [UST_XWIDE_W-1:0] chol_dnorm;
  wire mac_x_req;
  wire [UST_LAYER_W-1:0] mac_x_row;
  wire [UST_LAYER_W-1:0] mac_x_col;
  wire [UST_CWIDE_W-1:0] chol_x_data;

  // memory ports
  wire ctl_mem_vexp_clear;
  wire ctl_mem_vexp_buf;
  wire [2*VEXP_W-1:0] mem_vexp;

  wire dma_mem_req;
  wire dma_mem_we;
  wire [2:0] dma_mem_region;
  wire dma_mem_buf;
  wire dma_mem_col;
  wire [UST_IDX_W-1:0] dma_mem_major;
  wire [UST_IDX_W-1:0] dma_mem_minor;
  wire [UST_LANES-1:0] dma_mem_mask;
  wire [VEC_W-1:0] dma_mem_wdata;
  wire dma_memr_req;
  wire [2:0] dma_memr_region;
  wire dma_memr_buf;
  wire dma_memr_col;
  wire [UST_IDX_W-1:0] dma_memr_major;
  wire [UST_IDX_W-1:0] dma_memr_minor;
  wire [VEC_W-1:0] mem_dma_memr_rdata;

  wire mac_mema_req;
  wire [2:0] mac_mema_region;
  wire mac_mema_buf;
  wire mac_mema_col;
  wire [UST_IDX_W-1:0] mac_mema_major;
  wire [UST_IDX_W-1:0] mac_mema_minor;
  wire [VEC_W-1:0] mem_mac_mema_rdata;

  wire mac_mems_req;
  wire [2:0] mac_mems_region;
  wire mac_mems_buf;
  wire mac_mems_col;
  wire [UST_IDX_W-1:0] mac_mems_major;
  wire [UST_IDX_W-1:0] mac_mems_minor;
  wire [VEC_W-1:0] mem_mac_mems_rdata;

  wire mac_memw_req;
  wire mac_memw_we;
  wire [2:0] mac_memw_region;
  wire mac_memw_buf;
  wire mac_memw_col;
  wire [UST_IDX_W-1:0] mac_memw_major;
  wire [UST_IDX_W-1:0] mac_memw_minor;
  wire [UST_LANES-1:0] mac_memw_mask;
  wire [VEC_W-1:0] mac_memw_wdata;

  wire user_mem_req;
  wire [2:0] user_mem_region;
  wire user_mem_buf;
  wire user_mem_col;
  wire [UST_IDX_W-1:0] user_mem_major;
  wire [UST_IDX_W-1:0] user_mem_minor;
  wire [VEC_W-1:0] mem_user_mem_rdata;

  wire chol_mem_req;
  wire [2:0] chol_mem_region;
  wire chol_mem_buf;
  wire chol_mem_col;
  wire [UST_IDX_W-1:0] chol_mem_major;
  wire [UST_IDX_W-1:0] chol_mem_minor;
  wire [VEC_W-1:0] mem_chol_mem_rdata;

  // reset release
  ust_sync_rst u_sync_rst (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rst_core_n)
  );

  ust_ctl u_ctl (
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
      .ctl_row_user(ctl_row_user),
      .ctl_phase(ctl_phase),
      .ctl_dma_rd_start(ctl_dma_rd_start),
      .ctl_dma_rd_cmd(ctl_dma_rd_cmd),
      .ctl_dma_rd_addr(ctl_dma_rd_addr),
      .ctl_dma_rd_buf(ctl_dma_rd_buf),
      .ctl_dma_rd_rows(ctl_dma_rd_rows),
      .ctl_dma_rd_cols(ctl_dma_rd_cols),
      .dma_rd_done(dma_rd_done),
      .dma_rd_err(dma_rd_err),
      .ctl_dma_wr_start(ctl_dma_wr_start),
      .ctl_dma_wr_cmd(ctl_dma_wr_cmd),
      .ctl_dma_wr_addr(ctl_dma_wr_addr),
      .ctl_dma_wr_buf(ctl_dma_wr_buf),
      .ctl_dma_record(ctl_dma_record),
      .ctl_dma_wr_rows(ctl_dma_wr_rows),
      .ctl_dma_wr_cols(ctl_dma_wr_cols),
      .dma_wr_done(dma_wr_done),
      .dma_wr_err(dma_wr_err),
      .dma_desc_valid(dma_desc_valid),
      .dma_desc_word(dma_desc_word),
      .dma_desc_data(dma_desc_data),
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

  ust_dma u_dma (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_dma_rd_start(ctl_dma_rd_start),
      .ctl_dma_rd_cmd(ctl_dma_rd_cmd),
      .ctl_dma_rd_addr(ctl_dma_rd_addr),
      .ctl_dma_rd_buf(ctl_dma_rd_buf),
      .ctl_dma_rd_rows(ctl_dma_rd_rows),
      .ctl_dma_rd_cols(ctl_dma_rd_cols),
      .dma_rd_done(dma_rd_done),
      .dma_rd_err(dma_rd_err),
      .ctl_dma_wr_start(ctl_dma_wr_start),
      .ctl_dma_wr_cmd(ctl_dma_wr_cmd),
      .ctl_dma_wr_addr(ctl_dma_wr_addr),
      .ctl_dma_wr_buf(ctl_dma_wr_buf),
      .ctl_dma_record(ctl_dma_record),
      .ctl_dma_wr_rows(ctl_dma_wr_rows),
      .ctl_dma_wr_cols(ctl_dma_wr_cols),
      .dma_wr_done(dma_wr_done),
      .dma_wr_err(dma_wr_err),
      .dma_desc_valid(dma_desc_valid),
      .dma_desc_word(dma_desc_word),
      .dma_desc_data(dma_desc_data),
      .dma_mem_req(dma_mem_req),
      .dma_mem_we(dma_mem_we),
      .dma_mem_region(dma_mem_region),
      .dma_mem_buf(dma_mem_buf),
      .dma_mem_col(dma_mem_col),
      .dma_mem_major(dma_mem_major),
      .dma_mem_minor(dma_mem_minor),
      .dma_mem_mask(dma_mem_mask),
      .dma_mem_wdata(dma_mem_wdata),
      .dma_memr_req(dma_memr_req),
      .dma_memr_region(dma_memr_region),
      .dma_memr_buf(dma_memr_buf),
      .dma_memr_col(dma_memr_col),
      .dma_memr_major(dma_memr_major),
      .dma_memr_minor(dma_memr_minor),
      .mem_dma_memr_rdata(mem_dma_memr_rdata),
      .mem_vexp(mem_vexp),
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

  ust_mem u_mem (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_phase(ctl_phase),
      .ctl_mem_vexp_clear(ctl_mem_vexp_clear),
      .ctl_mem_vexp_buf(ctl_mem_vexp_buf),
      .mem_vexp(mem_vexp),
      .dma_mem_req(dma_mem_req),
      .dma_mem_we(dma_mem_we),
      .dma_mem_region(dma_mem_region),
      .dma_mem_buf(dma_mem_buf),
      .dma_mem_col(dma_mem_col),
      .dma_mem_major(dma_mem_major),
      .dma_mem_minor(dma_mem_minor),
      .dma_mem_mask(dma_mem_mask),
      .dma_mem_wdata(dma_mem_wdata),
      .dma_memr_req(dma_memr_req),
      .dma_memr_region(dma_memr_region),
      .dma_memr_buf(dma_memr_buf),
      .dma_memr_col(dma_memr_col),
      .dma_memr_major(dma_memr_major),
      .dma_memr_minor(dma_memr_minor),
      .mem_dma_memr_rdata(mem_dma_memr_rdata),
      .mac_mema_req(mac_mema_req),
      .mac_mema_region(mac_mema_region),
      .mac_mema_buf(mac_mema_buf),
      .mac_mema_col(mac_mema_col),
      .mac_mema_major(mac_mema_major),
      .mac_mema_minor(mac_mema_minor),
      .mem_mac_mema_rdata(mem_mac_mema_rdata),
      .mac_mems_req(mac_mems_req),
      .mac_mems_region(mac_mems_region),
      .mac_mems_buf(mac_mems_buf),
      .mac_mems_col(mac_mems_col),
      .mac_mems_major(mac_mems_major),
      .mac_mems_minor(mac_mems_minor),
      .mem_mac_mems_rdata(mem_mac_mems_rdata),
      .mac_memw_req(mac_memw_req),
      .mac_memw_we(mac_memw_we),
      .mac_memw_region(mac_memw_region),
      .mac_memw_buf(mac_memw_buf),
      .mac_memw_col(mac_memw_col),
      .mac_memw_major(mac_memw_major),
      .mac_memw_minor(mac_memw_minor),
      .mac_memw_mask(mac_memw_mask),
      .mac_memw_wdata(mac_memw_wdata),
      .user_mem_req(user_mem_req),
      .user_mem_region(user_mem_region),
      .user_mem_buf(user_mem_buf),
      .user_mem_col(user_mem_col),
      .user_mem_major(user_mem_major),
      .user_mem_minor(user_mem_minor),
      .mem_user_mem_rdata(mem_user_mem_rdata),
      .chol_mem_req(chol_mem_req),
      .chol_mem_region(chol_mem_region),
      .chol_mem_buf(chol_mem_buf),
      .chol_mem_col(chol_mem_col),
      .chol_mem_major(chol_mem_major),
      .chol_mem_minor(chol_mem_minor),
      .mem_chol_mem_rdata(mem_chol_mem_rdata)
  );

  ust_mac u_mac (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_mac_start(ctl_mac_start),
      .ctl_mac_op(ctl_mac_op),
      .ctl_mac_hbuf(ctl_mac_hbuf),
      .ctl_mac_vbuf(ctl_mac_vbuf),
      .ctl_mac_scale(ctl_mac_scale),
      .ctl_job_m(ctl_job_m),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(ctl_job_n),
      .ctl_user_nrx(ctl_user_nrx),
      .ctl_user_row0(ctl_user_row0),
      .ctl_user_layer0(ctl_user_layer0),
      .ctl_layer_user(ctl_layer_user),
      .mac_done(mac_done),
      .mac_pv(mac_pv),
      .mac_hv_rows(mac_hv_rows),
      .mac_mema_req(mac_mema_req),
      .mac_mema_region(mac_mema_region),
      .mac_mema_buf(mac_mema_buf),
      .mac_mema_col(mac_mema_col),
      .mac_mema_major(mac_mema_major),
      .mac_mema_minor(mac_mema_minor),
      .mem_mac_mema_rdata(mem_mac_mema_rdata),
      .mac_mems_req(mac_mems_req),
      .mac_mems_region(mac_mems_region),
      .mac_mems_buf(mac_mems_buf),
      .mac_mems_col(mac_mems_col),
      .mac_mems_major(mac_mems_major),
      .mac_mems_minor(mac_mems_minor),
      .mem_mac_mems_rdata(mem_mac_mems_rdata),
      .mac_memw_req(mac_memw_req),
      .mac_memw_we(mac_memw_we),
      .mac_memw_region(mac_memw_region),
      .mac_memw_buf(mac_memw_buf),
      .mac_memw_col(mac_memw_col),
      .mac_memw_major(mac_memw_major),
      .mac_memw_minor(mac_memw_minor),
      .mac_memw_mask(mac_memw_mask),
      .mac_memw_wdata(mac_memw_wdata),
      .mac_t_req(mac_t_req),
      .mac_t_layer(mac_t_layer),
      .mac_t_col(mac_t_col),
      .user_t_data(user_t_data),
      .mac_x_req(mac_x_req),
      .mac_x_row(mac_x_row),
      .mac_x_col(mac_x_col),
      .chol_x_data(chol_x_data)
  );

  ust_user u_user (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_user_start(ctl_user_start),
      .ctl_user_iter(ctl_user_iter),
      .ctl_job_k(ctl_job_k),
      .ctl_job_l(ctl_job_l),
      .ctl_job_n(ctl_job_n),
      .ctl_job_thr(ctl_job_thr),
      .ctl_user_nrx(ctl_user_nrx),
      .ctl_user_nstr(ctl_user_nstr),
      .ctl_user_row0(ctl_user_row0),
      .ctl_user_layer0(ctl_user_layer0),
      .ctl_user_alpha(ctl_user_alpha),
      .ctl_user_sigma2(ctl_user_sigma2),
      .ctl_layer_user(ctl_layer_user),
      .mac_hv_rows(mac_hv_rows),
      .user_mem_req(user_mem_req),
      .user_mem_region(user_mem_region),
      .user_mem_buf(user_mem_buf),
      .user_mem_col(user_mem_col),
      .user_mem_major(user_mem_major),
      .user_mem_minor(user_mem_minor),
      .mem_user_mem_rdata(mem_user_mem_rdata),
      .mac_t_req(mac_t_req),
      .mac_t_layer(mac_t_layer),
      .mac_t_col(mac_t_col),
      .user_t_data(user_t_data),
      .chol_d_req(chol_d_req),
      .chol_d_row(chol_d_row),
      .pwr_d_shift(pwr_d_shift),
      .user_d_data(user_d_data),
      .user_done(user_done),
      .user_wsr(user_wsr),
      .user_guard_fail(user_guard_fail),
      .user_converged(user_converged),
      .user_numeric(user_numeric)
  );

  ust_chol u_chol (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_job_l(ctl_job_l),
      .ctl_layer_user(ctl_layer_user),
      .ctl_user_layer0(ctl_user_layer0),
      .pwr_chol_start(pwr_chol_start),
      .pwr_chol_slot(pwr_chol_slot),
      .pwr_chol_mu(pwr_chol_mu),
      .chol_ready(chol_ready),
      .chol_done(chol_done),
      .chol_done_slot(chol_done_slot),
      .chol_ynorm(chol_ynorm),
      .chol_xnorm(chol_xnorm),
      .chol_infeasible(chol_infeasible),
      .chol_pivot_fail(chol_pivot_fail),
      .chol_min_diag(chol_min_diag),
      .chol_trace(chol_trace),
      .chol_max_diag(chol_max_diag),
      .chol_dnorm(chol_dnorm),
      .pwr_x_slot(pwr_x_slot),
      .chol_mem_req(chol_mem_req),
      .chol_mem_region(chol_mem_region),
      .chol_mem_buf(chol_mem_buf),
      .chol_mem_col(chol_mem_col),
      .chol_mem_major(chol_mem_major),
      .chol_mem_minor(chol_mem_minor),
      .mem_chol_mem_rdata(mem_chol_mem_rdata),
      .chol_d_req(chol_d_req),
      .chol_d_row(chol_d_row),
      .user_d_data(user_d_data),
      .mac_x_req(mac_x_req),
      .mac_x_row(mac_x_row),
      .mac_x_col(mac_x_col),
      .chol_x_data(chol_x_data)
  );

  ust_pwr u_pwr (
      .clk(clk),
      .rst_n(rst_core_n),
      .ctl_job_p(ctl_job_p),
      .ctl_job_rounds(ctl_job_rounds),
      .ctl_pwr_start(ctl_pwr_start),
      .pwr_done(pwr_done),
      .pwr_mu(pwr_mu),
      .pwr_mu0_infeasible(pwr_mu0_infeasible),
      .pwr_search_fail(pwr_search_fail),
      .pwr_x_slot(pwr_x_slot),
      .ctl_pwr_scale_start(ctl_pwr_scale_start),
      .ctl_pwr_scale_force(ctl_pwr_scale_force),
      .mac_pv(mac_pv),
      .pwr_scale_done(pwr_scale_done),
      .pwr_scale_run(pwr_scale_run),
      .pwr_scale(pwr_scale),
      .pwr_scale_second(pwr_scale_second),
      .pwr_scale_split(pwr_scale_split),
      .pwr_chol_start(pwr_chol_start),
      .pwr_chol_slot(pwr_chol_slot),
      .pwr_chol_mu(pwr_chol_mu),
      .chol_ready(chol_ready),
      .chol_done(chol_done),
      .chol_done_slot(chol_done_slot),
      .chol_ynorm(chol_ynorm),
      .chol_xnorm(chol_xnorm),
      .chol_infeasible(chol_infeasible),
      .chol_pivot_fail(chol_pivot_fail),
      .chol_min_diag(chol_min_diag),
      .chol_trace(chol_trace),
      .chol_max_diag(chol_max_diag),
      .chol_dnorm(chol_dnorm),
      .pwr_d_shift(pwr_d_shift)
  );
endmodule
