ust_user_chk.sv
ust_user_core_chk.sv
ust_user_lane_chk.sv
ust_user_bind.sv
