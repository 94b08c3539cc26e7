ust_jrot_cmul.v
ust_jrot_lane.v
ust_jrot_csadd.v
ust_jrot_prod.v
ust_jrot_dot.v
ust_jrot_comb.v
ust_jrot_round.v
ust_jrot_gram.v
ust_jrot.v
