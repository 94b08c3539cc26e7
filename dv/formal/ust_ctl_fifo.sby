[tasks]
queue prove
comp prove
small prove
jqueue prove
jcomp prove
queue_cover cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
queue: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=26 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
queue_cover: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=26 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
small: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=8 -G DEPTH=4 -G PTR_W=2 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
comp: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=38 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
jqueue: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=26 -G DEPTH=16 -G PTR_W=4 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
jcomp: read_slang -DFORMAL --top ust_ctl_fifo_formal -G WIDTH=36 -G DEPTH=16 -G PTR_W=4 ust_ctl_fifo.v ust_ctl_fifo_formal.sv
prep -top ust_ctl_fifo_formal

[files]
../../rtl/ctl/ust_ctl_fifo.v
ust_ctl_fifo_formal.sv
