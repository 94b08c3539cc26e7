ust_top.v
