ust_dma_burst.v
ust_dma.v
