ust_jseq_checker.sv
ust_jseq_bind.sv
