ust_mac_seq.v
ust_mac_lane.v
ust_mac_drain.v
ust_mac_power.v
ust_mac.v
