ust_jseq.v
