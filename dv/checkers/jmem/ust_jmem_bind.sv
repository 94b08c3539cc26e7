bind ust_jmem ust_jmem_checker u_jmem_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jdma_mem_we(jdma_mem_we),
    .jdma_mem_addr(jdma_mem_addr),
    .jrot_mem_we(jrot_mem_we),
    .jrot_mem_addr(jrot_mem_addr),
    .jseq_mem_re(jseq_mem_re),
    .jseq_mem_addr(jseq_mem_addr)
);
