[gold]
read_verilog -sv -lib gold/rtl/jev/ang/ust_jang_mant_mul.v
read_verilog -sv -Igold/rtl/include gold/rtl/jev/ang/ust_jang_onep.v wrap_onep.v
prep -top wrap_onep
flatten
opt_clean

[gate]
read_verilog -sv -lib gate/rtl/jev/ang/ust_jang_mant_mul.v
read_verilog -sv -Igate/rtl/include gate/rtl/jev/ang/ust_jang_onep.v wrap_onep.v
prep -top wrap_onep
flatten
opt_clean

# The product is identical on both sides and kept as a black box. The shift, zero and range
# flags of the unit and the nets of the assumption are left unmatched, so that the partition of
# y runs through the mutated stage-1 register back to the ports and the assumption in wrap_onep.
[match *]
gold-nomatch /^(a_exp|b_exp|zero|exp_sum|a_fit)$/
gate-nomatch /^(a_exp|b_exp|zero|exp_sum|a_fit)$/
gold-nomatch /u_onep\.(?!u_mul$).*/
gate-nomatch /u_onep\.(?!u_mul$).*/

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
depth 6
