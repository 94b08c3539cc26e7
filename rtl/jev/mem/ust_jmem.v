module ust_jmem (
    clk,
    rst_n,
    jdma_mem_we,
    jdma_mem_addr,
    jdma_mem_data,
    jrot_mem_we,
    jrot_mem_addr,
    jrot_mem_data,
    jseq_mem_re,
    jseq_mem_addr,
    jmem_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ust_fmt.vh"
  `include "ust_jev.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = UST_JEV_COLS * UST_JEV_SLICES;

  input clk;
  input rst_n;
  input jdma_mem_we;
  input [UST_JEV_MADDR_W-1:0] jdma_mem_addr;
  input [UST_JEV_SLICE_W-1:0] jdma_mem_data;
  input jrot_mem_we;
  input [UST_JEV_MADDR_W-1:0] jrot_mem_addr;
  input [UST_JEV_SLICE_W-1:0] jrot_mem_data;
  input jseq_mem_re;
  input [UST_JEV_MADDR_W-1:0] jseq_mem_addr;
  output [UST_JEV_SLICE_W-1:0] jmem_rd_data;

  // write port, the load and the sweep never write in one cycle
  wire mem_wr_en = jdma_mem_we | jrot_mem_we;
  wire [UST_JEV_MADDR_W-1:0] mem_wr_addr = jdma_mem_we ? jdma_mem_addr : jrot_mem_addr;
  wire [UST_JEV_SLICE_W-1:0] mem_wr_data = jdma_mem_we ? jdma_mem_data : jrot_mem_data;

  wire [UST_JEV_SLICE_W-1:0] mem_rd_word;

  // one element lane per macro
  genvar element;
  generate
    for (element = 0; element < UST_JEV_SLICE; element = element + 1) begin : g_element
      ust_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(UST_CWIDE_W)
      ) u_ram (
          .clk(clk),
          .wr_en(mem_wr_en),
          .wr_addr(mem_wr_addr),
          .wr_data(mem_wr_data[element*UST_CWIDE_W+:UST_CWIDE_W]),
          .rd_en(jseq_mem_re),
          .rd_addr(jseq_mem_addr),
          .rd_data(mem_rd_word[element*UST_CWIDE_W+:UST_CWIDE_W])
      );
    end
  endgenerate

  // output register, loaded only behind a read
  reg mem_rd_s1;
  reg [UST_JEV_SLICE_W-1:0] mem_rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_s1 <= 1'b0;
    end else begin
      mem_rd_s1 <= jseq_mem_re;
    end
  end

  always @(posedge clk) begin
    if (mem_rd_s1) begin
      mem_rd_data_s2 <= mem_rd_word;
    end
  end

  assign jmem_rd_data = mem_rd_data_s2;

endmodule
