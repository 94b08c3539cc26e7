[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/small gold/rtl/mac/ust_mac_drain.v
prep -top ust_mac_drain
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/small gate/rtl/mac/ust_mac_drain.v
prep -top ust_mac_drain
opt_clean

# In the small build L_max equals the lane count, so the copy below the mutated line sets every
# lane of drn_shifted. The drain is compared at its own ports, every lane of the write data in
# every cycle, with no assumption.

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
