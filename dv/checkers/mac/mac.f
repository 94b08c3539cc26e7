ust_mac_checker.sv
ust_mac_bind.sv
