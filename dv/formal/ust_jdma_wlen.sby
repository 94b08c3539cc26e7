[tasks]
prove
beats
cover

[options]
prove: mode prove
prove: depth 4
beats: mode prove
beats: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL --top ust_jdma_wlen_formal ust_jdma_wlen.v ust_jdma_wlen_formal.sv
cover: read_slang -DFORMAL --top ust_jdma_wlen_formal ust_jdma_wlen.v ust_jdma_wlen_formal.sv
beats: read_slang -DFORMAL -DFORMAL_BEATS --top ust_jdma_wlen_formal ust_jdma_wlen.v ust_jdma_wlen_formal.sv
prep -top ust_jdma_wlen_formal

[files]
../../rtl/jev/dma/ust_jdma_wlen.v
ust_jdma_wlen_formal.sv
