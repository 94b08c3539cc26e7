bind ust_dma ust_dma_checker u_ust_dma_checker (.*);
bind ust_dma_burst ust_dma_burst_checker u_ust_dma_burst_checker (.*);
