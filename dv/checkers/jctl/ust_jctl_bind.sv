bind ust_jctl ust_jctl_checker u_ust_jctl_checker (.*);
