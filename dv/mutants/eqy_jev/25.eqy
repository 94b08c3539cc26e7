[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/jev/ctl/ust_jctl_seq.v
prep -top ust_jctl_seq
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/jev/ctl/ust_jctl_seq.v
prep -top ust_jctl_seq
flatten
opt_clean

[strategy sby]
use sby
