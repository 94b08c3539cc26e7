module ust_jdma (
    clk,
    rst_n,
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
    jdma_mem_we,
    jdma_mem_addr,
    jdma_mem_data,
    jout_eig,
    jout_vexp,
    jdma_vec_start,
    jrot_vec_valid,
    jrot_vec_data,
    jdma_vec_credit,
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
  // shared definitions, of which each module uses a few
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam BEAT_BYTES = UST_JEV_AXI_DW / 8;
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);

  // fixed AXI attributes
  localparam [ID_W-1:0] AXI_ID = 4'd0;
  localparam [2:0] AXI_SIZE = BEAT_SHIFT[2:0];
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  input clk;
  input rst_n;
  input jctl_cmd_valid;
  output jdma_cmd_ready;
  input [2:0] jctl_cmd_op;
  input [ADDR_W-1:0] jctl_cmd_addr;
  input [UST_JEV_DIM_W-1:0] jctl_job_m;
  input [UST_JEV_DIM_W-1:0] jctl_job_bout;
  input [UST_JEV_REC_W-1:0] jctl_rec_data;
  output jdma_cmd_done;
  output jdma_cmd_err;
  output [UST_JEV_DESC_W-1:0] jdma_desc_data;
  output [UST_BF_EXP_W-1:0] jdma_load_emax;
  output jdma_load_not_psd;
  output jdma_mem_we;
  output [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  output [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  input [UST_JEV_LIST_W-1:0] jout_eig;
  input [UST_JEV_VEXP_W-1:0] jout_vexp;
  output jdma_vec_start;
  input jrot_vec_valid;
  input [UST_JEV_SLICE_W-1:0] jrot_vec_data;
  output jdma_vec_credit;
  output [ID_W-1:0] m_axi_awid;
  output [ADDR_W-1:0] m_axi_awaddr;
  output [LEN_W-1:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [UST_JEV_AXI_DW-1:0] m_axi_wdata;
  output [BEAT_BYTES-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  // one ID is used, so the response IDs carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  input [ID_W-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [ID_W-1:0] m_axi_arid;
  output [ADDR_W-1:0] m_axi_araddr;
  output [LEN_W-1:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input [ID_W-1:0] m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input [UST_JEV_AXI_DW-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  assign m_axi_awid = AXI_ID;
  assign m_axi_awsize = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;
  assign m_axi_arid = AXI_ID;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;

  // one command at a time, on the read or the write stream by its kind
  reg  cmd_busy;
  wire cmd_fire = jctl_cmd_valid && jdma_cmd_ready;
  wire cmd_read = (jctl_cmd_op == UST_JCMD_DESC) || (jctl_cmd_op == UST_JCMD_LOAD);
  wire load_done;
  wire load_err;
  wire store_done;
  wire store_err;

  assign jdma_cmd_ready = !cmd_busy;
  assign jdma_cmd_done  = load_done || store_done;
  assign jdma_cmd_err   = (load_done && load_err) || (store_done && store_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_busy <= 1'b0;
    else if (cmd_fire) cmd_busy <= 1'b1;
    else if (jdma_cmd_done) cmd_busy <= 1'b0;
  end

  ust_jdma_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .load_start(cmd_fire && cmd_read),
      .load_desc(jctl_cmd_op == UST_JCMD_DESC),
      .load_addr(jctl_cmd_addr),
      .jctl_job_m(jctl_job_m),
      .load_done(load_done),
      .load_err(load_err),
      .jdma_desc_data(jdma_desc_data),
      .jdma_load_emax(jdma_load_emax),
      .jdma_load_not_psd(jdma_load_not_psd),
      .jdma_mem_we(jdma_mem_we),
      .jdma_mem_addr(jdma_mem_addr),
      .jdma_mem_data(jdma_mem_data),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  ust_jdma_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_start(cmd_fire && !cmd_read),
      .store_op(jctl_cmd_op),
      .store_addr(jctl_cmd_addr),
      .jctl_job_m(jctl_job_m),
      .jctl_job_bout(jctl_job_bout),
      .jctl_rec_data(jctl_rec_data),
      .store_done(store_done),
      .store_err(store_err),
      .jout_eig(jout_eig),
      .jout_vexp(jout_vexp),
      .jdma_vec_start(jdma_vec_start),
      .jrot_vec_valid(jrot_vec_valid),
      .jrot_vec_data(jrot_vec_data),
      .jdma_vec_credit(jdma_vec_credit),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

endmodule
