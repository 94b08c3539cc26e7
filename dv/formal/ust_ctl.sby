[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ust_ctl_formal -I small -I include ust_ctl_fifo.v ust_ctl_regs.v ust_ctl_desc.v ust_ctl_seq.v ust_ctl.v ust_ctl_formal.sv
prep -top ust_ctl_formal

[files]
small/ust_build.vh ../../rtl/build/small/ust_build.vh
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
include/ust_ops.vh ../../rtl/include/ust_ops.vh
include/ust_regs.vh ../../rtl/include/ust_regs.vh
../../rtl/ctl/ust_ctl_fifo.v
../../rtl/ctl/ust_ctl_regs.v
../../rtl/ctl/ust_ctl_desc.v
../../rtl/ctl/ust_ctl_seq.v
../../rtl/ctl/ust_ctl.v
ust_ctl_formal.sv
