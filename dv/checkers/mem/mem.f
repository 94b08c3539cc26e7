ust_mem_checker.sv
ust_mem_bind.sv
