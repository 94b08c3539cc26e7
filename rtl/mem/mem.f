ust_mem_addr.v
ust_mem_rot.v
ust_mem_region.v
ust_mem.v
