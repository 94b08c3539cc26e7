ust_dma_checker.sv
ust_dma_burst_checker.sv
ust_dma_bind.sv
