ust_ctl_checker.sv
ust_ctl_bind.sv
