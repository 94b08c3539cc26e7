ust_user_prog.v
ust_user_lane.v
ust_user_core.v
ust_user.v
