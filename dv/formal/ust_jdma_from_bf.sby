[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ust_jdma_from_bf_formal -I include ust_bf_to_fp.v ust_jdma_from_bf.v ust_jdma_from_bf_formal.sv
prep -flatten -top ust_jdma_from_bf_formal

[files]
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
../../rtl/lib/ust_bf_to_fp.v
../../rtl/jev/dma/ust_jdma_from_bf.v
ust_jdma_from_bf_formal.sv
