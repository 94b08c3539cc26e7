ust_jev.v
