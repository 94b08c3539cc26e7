module ust_jmem_checker (
    input logic clk,
    input logic rst_n,
    input logic jdma_mem_we,
    input logic [6:0] jdma_mem_addr,
    input logic jrot_mem_we,
    input logic [6:0] jrot_mem_addr,
    input logic jseq_mem_re,
    input logic [6:0] jseq_mem_addr
);

  // the load and the sweep share one write port
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(jdma_mem_we && jrot_mem_we))
  else $error("ust_jmem: load and sweep write in one cycle");

  // the macro's read of a slice written on the same edge is not relied upon
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      jseq_mem_re && (jdma_mem_we || jrot_mem_we) |->
      jseq_mem_addr != (jdma_mem_we ? jdma_mem_addr : jrot_mem_addr))
  else $error("ust_jmem: read of the slice being written");

endmodule
