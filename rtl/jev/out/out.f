ust_jout_sort.v
ust_jout_acc.v
ust_jout.v
