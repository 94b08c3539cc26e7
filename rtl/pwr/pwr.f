ust_pwr.v
