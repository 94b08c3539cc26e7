ust_jrot_checker.sv
ust_jrot_bind.sv
