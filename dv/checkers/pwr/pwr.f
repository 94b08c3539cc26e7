ust_pwr_chk.sv
ust_pwr_bind.sv
