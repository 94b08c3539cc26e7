[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 34
cover: mode cover
cover: depth 60

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL --top ust_mac_formal -I small -I include ust_fp_add.v ust_fp_mul.v ust_fp_mul_split.v ust_cadd.v ust_cmul.v ust_fp_narrow.v ust_fp_widen.v ust_mac_seq.v ust_mac_lane.v ust_mac_drain.v ust_mac_power.v ust_mac.v ust_mac_formal.sv
prep -flatten -top ust_mac_formal
splitnets -driver
opt -full
wreduce
opt_clean

[files]
small/ust_build.vh ../../rtl/build/small/ust_build.vh
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
include/ust_ops.vh ../../rtl/include/ust_ops.vh
../../rtl/lib/ust_fp_add.v
../../rtl/lib/ust_fp_mul.v
../../rtl/lib/ust_fp_mul_split.v
../../rtl/lib/ust_cadd.v
../../rtl/lib/ust_cmul.v
../../rtl/lib/ust_fp_narrow.v
../../rtl/lib/ust_fp_widen.v
../../rtl/mac/ust_mac_seq.v
../../rtl/mac/ust_mac_lane.v
../../rtl/mac/ust_mac_drain.v
../../rtl/mac/ust_mac_power.v
../../rtl/mac/ust_mac.v
ust_mac_formal.sv
