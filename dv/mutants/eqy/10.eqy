[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/mac/ust_mac_seq.v wrap_mac_seq.v
prep -top wrap_mac_seq
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/mac/ust_mac_seq.v wrap_mac_seq.v
prep -top wrap_mac_seq
flatten
opt_clean

# The request and minor registers of the second array port and the issue condition are left
# unmatched, as the minor register has the mutated reset value. The partition of the masked minor
# field then holds both registers and sees that the request is set only on an issue of the first
# family, in the cycle in which the minor field is loaded.
[match *]
gold-nomatch /^(mems_req|mems_minor|u_seq\.mac_mems_req|u_seq\.mac_mems_minor|u_seq\.a_issue)$/
gate-nomatch /^(mems_req|mems_minor|u_seq\.mac_mems_req|u_seq\.mac_mems_minor|u_seq\.a_issue)$/

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
