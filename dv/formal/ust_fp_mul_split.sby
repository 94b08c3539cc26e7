[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ust_fp_mul_split_formal -I include ust_fp_mul.v ust_fp_mul_split.v ust_fp_mul_split_formal.sv
prep -flatten -top ust_fp_mul_split_formal

[files]
include/ust_fmt.vh ../../rtl/include/ust_fmt.vh
../../rtl/lib/ust_fp_mul.v
../../rtl/lib/ust_fp_mul_split.v
ust_fp_mul_split_formal.sv
