ust_ctl_fifo.v
ust_ctl_regs.v
ust_ctl_desc.v
ust_ctl_seq.v
ust_ctl.v
