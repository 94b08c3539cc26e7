[tasks]
safety
progress

[options]
mode prove
safety: depth 4
progress: depth 40

[engines]
smtbmc yices

[script]
safety: read_slang -DFORMAL --top ust_dma_burst_formal -I small ust_dma_burst.v ust_dma_burst_formal.sv
progress: read_slang -DFORMAL -DFAIR --top ust_dma_burst_formal -I small ust_dma_burst.v ust_dma_burst_formal.sv
prep -top ust_dma_burst_formal

[files]
small/ust_build.vh ../../rtl/build/small/ust_build.vh
../../rtl/dma/ust_dma_burst.v
ust_dma_burst_formal.sv
