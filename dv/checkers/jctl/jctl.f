ust_jctl_checker.sv
ust_jctl_bind.sv
