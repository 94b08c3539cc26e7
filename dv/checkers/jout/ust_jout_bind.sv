bind ust_jout ust_jout_checker u_jout_checker (.*);
