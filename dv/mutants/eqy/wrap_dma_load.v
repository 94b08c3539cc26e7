module wrap_dma_load (
    clk,
    rst_n,
    ctl_dma_rd_start,
    ctl_dma_rd_cmd,
    ctl_dma_rd_addr,
    ctl_dma_rd_buf,
    ctl_dma_rd_rows,
    ctl_dma_rd_cols,
    dma_rd_done,
    dma_rd_err,
    dma_desc_valid,
    dma_desc_word,
    dma_desc_data,
    dma_mem_req,
    dma_mem_we,
    dma_mem_region,
    dma_mem_buf,
    dma_mem_col,
    dma_mem_major,
    dma_mem_minor,
    dma_mem_mask,
    dma_mem_wdata,
    mask_key,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rresp,
    m_axi_rdata,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);
  /* verilator lint_off UNUSEDPARAM */
  `include "ust_build.vh"
  `include "ust_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = 32;
  localparam LEN_W = 8;
  localparam WORD_W = 7;
  localparam VEC_W = UST_CWIDE_W * UST_LANES;

  input clk;
  input rst_n;
  input ctl_dma_rd_start;
  input [2:0] ctl_dma_rd_cmd;
  input [ADDR_W-1:0] ctl_dma_rd_addr;
  input ctl_dma_rd_buf;
  input [UST_DIM_W-1:0] ctl_dma_rd_rows;
  input [UST_DIM_W-1:0] ctl_dma_rd_cols;
  output dma_rd_done;
  output dma_rd_err;
  output dma_desc_valid;
  output [WORD_W-1:0] dma_desc_word;
  output [UST_WIDE_W-1:0] dma_desc_data;
  output dma_mem_req;
  output dma_mem_we;
  output [2:0] dma_mem_region;
  output dma_mem_buf;
  output dma_mem_col;
  output [UST_IDX_W-1:0] dma_mem_major;
  output [UST_IDX_W-1:0] dma_mem_minor;
  output [UST_LANES-1:0] dma_mem_mask;
  output [VEC_W-1:0] dma_mem_wdata;
  input [UST_LANES-1:0] mask_key;
  output [ADDR_W-1:0] m_axi_araddr;
  output [LEN_W-1:0] m_axi_arlen;
  output m_axi_arvalid;
  input m_axi_arready;
  input [1:0] m_axi_rresp;
  input [UST_AXI_DW-1:0] m_axi_rdata;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  wire [UST_LANES-1:0] load_mask;
  wire [VEC_W-1:0] load_wdata;

  // ust_dma passes the load's write port to ust_mem unchanged, so the load stream alone is taken
  ust_dma_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_dma_rd_start(ctl_dma_rd_start),
      .ctl_dma_rd_cmd(ctl_dma_rd_cmd),
      .ctl_dma_rd_addr(ctl_dma_rd_addr),
      .ctl_dma_rd_buf(ctl_dma_rd_buf),
      .ctl_dma_rd_rows(ctl_dma_rd_rows),
      .ctl_dma_rd_cols(ctl_dma_rd_cols),
      .dma_rd_done(dma_rd_done),
      .dma_rd_err(dma_rd_err),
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
      .dma_mem_mask(load_mask),
      .dma_mem_wdata(load_wdata),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // write data is compared on the lanes that the mask writes, as ust_mem writes no other lane
  genvar lane;
  generate
    for (lane = 0; lane < UST_LANES; lane = lane + 1) begin : g_seen
      assign dma_mem_wdata[lane*UST_CWIDE_W+:UST_CWIDE_W] =
          load_wdata[lane*UST_CWIDE_W+:UST_CWIDE_W] & {UST_CWIDE_W{load_mask[lane]}};
    end
  endgenerate

  // The mask leaves through an exclusive or with a free input, so the port is a net of its own.
  // The masking above then reads the load's mask register instead of a matched port, and the
  // mask is still compared for every value of mask_key.
  assign dma_mem_mask = load_mask ^ mask_key;
endmodule
