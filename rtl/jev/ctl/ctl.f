../../ctl/ust_ctl_fifo.v
ust_jctl_regs.v
ust_jctl_seq.v
ust_jctl.v
