[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ust_jctl_formal -I include ust_ctl_fifo.v ust_ctl_regs.v ust_jctl_seq.v ust_jctl.v ust_jctl_formal.sv
prep -top ust_jctl_formal

[files]
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
include/ust_regs.vh ../../rtl/include/ust_regs.vh
include/ust_jev.vh ../../rtl/include/ust_jev.vh
../../rtl/ctl/ust_ctl_fifo.v
../../rtl/ctl/ust_ctl_regs.v
../../rtl/jev/ctl/ust_jctl_seq.v
../../rtl/jev/ctl/ust_jctl.v
ust_jctl_formal.sv
