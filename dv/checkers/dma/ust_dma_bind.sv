bind ust_dma ust_dma_checker u_ust_dma_checker (.*);
