[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ust_jseq_formal -I small -I include ust_jseq.v ust_jseq_formal.sv
prep -top ust_jseq_formal

[files]
small/ust_jev.vh jseq_small/ust_jev.vh
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
include/ust_jcore.vh ../../rtl/include/ust_jcore.vh
../../rtl/jev/seq/ust_jseq.v
ust_jseq_formal.sv
