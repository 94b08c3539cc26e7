ust_chol_checker.sv
