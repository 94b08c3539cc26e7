../../ctl/ust_ctl_fifo.v
../../ctl/ust_ctl_regs.v
ust_jctl_seq.v
ust_jctl.v
