[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top mac_drain_busy -I large -I include ust_fp_add.v ust_fp_mul.v ust_fp_mul_split.v ust_cadd.v ust_cmul.v ust_fp_narrow.v ust_fp_widen.v ust_mac_seq.v ust_mac_lane.v ust_mac_drain.v ust_mac_power.v ust_mac.v mac_drain_busy.sv
prep -flatten -top mac_drain_busy
splitnets -driver
opt -full
wreduce
opt_clean

[files]
large/ust_build.vh gold/rtl/build/large/ust_build.vh
include/ust_fmt.vh gold/rtl/include/ust_fmt.vh
include/ust_ops.vh gold/rtl/include/ust_ops.vh
gold/rtl/lib/ust_fp_add.v
gold/rtl/lib/ust_fp_mul.v
gold/rtl/lib/ust_fp_mul_split.v
gold/rtl/lib/ust_cadd.v
gold/rtl/lib/ust_cmul.v
gold/rtl/lib/ust_fp_narrow.v
gold/rtl/lib/ust_fp_widen.v
gold/rtl/mac/ust_mac_seq.v
gold/rtl/mac/ust_mac_lane.v
gold/rtl/mac/ust_mac_drain.v
gold/rtl/mac/ust_mac_power.v
gold/rtl/mac/ust_mac.v
mac_drain_busy.sv
