+incdir+../../build/large
../../dma/ust_dma_burst.v
ust_jdma_wlen.v
ust_jdma_load.v
ust_jdma_conv.v
ust_jdma_from_bf.v
ust_jdma_store.v
ust_jdma.v
