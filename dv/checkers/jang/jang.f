ust_jang_checker.sv
ust_jang_bind.sv
