[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ctl_job_l -I large -I include ust_ctl_fifo.v ust_ctl_regs.v ust_ctl_desc.v ust_ctl_seq.v ust_ctl.v ctl_job_l.sv
prep -top ctl_job_l

[files]
large/ust_build.vh gold/rtl/build/large/ust_build.vh
include/ust_fmt.vh gold/rtl/include/ust_fmt.vh
include/ust_ops.vh gold/rtl/include/ust_ops.vh
include/ust_regs.vh gold/rtl/include/ust_regs.vh
gold/rtl/ctl/ust_ctl_fifo.v
gold/rtl/ctl/ust_ctl_regs.v
gold/rtl/ctl/ust_ctl_desc.v
gold/rtl/ctl/ust_ctl_seq.v
gold/rtl/ctl/ust_ctl.v
ctl_job_l.sv
