ust_jout_checker.sv
ust_jout_bind.sv
