ust_jmem.v
