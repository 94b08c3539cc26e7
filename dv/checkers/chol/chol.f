ust_chol_checker.sv
ust_chol_timing_checker.sv
