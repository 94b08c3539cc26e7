ust_jdma_checker.sv
ust_jdma_bind.sv
