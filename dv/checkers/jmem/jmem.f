ust_jmem_checker.sv
ust_jmem_bind.sv
