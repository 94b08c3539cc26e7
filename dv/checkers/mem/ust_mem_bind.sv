bind ust_mem ust_mem_checker u_ust_mem_checker (.*);
