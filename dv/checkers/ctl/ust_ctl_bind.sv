bind ust_ctl ust_ctl_checker u_ust_ctl_checker (.*, .q_entry(u_queue.entry));
