[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/build/large gold/rtl/chol/ust_chol_load.v gold/rtl/chol/ust_chol_units.v gold/rtl/chol/ust_chol_engine.v gold/rtl/chol/ust_chol_slots.v gold/rtl/lib/ust_cadd.v gold/rtl/lib/ust_fp_add.v gold/rtl/lib/ust_fp_mul.v gold/rtl/lib/ust_cmul.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/chol/ust_chol.v
prep -top ust_chol
opt_clean

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/build/large gate/rtl/chol/ust_chol_load.v gate/rtl/chol/ust_chol_units.v gate/rtl/chol/ust_chol_engine.v gate/rtl/chol/ust_chol_slots.v gate/rtl/lib/ust_cadd.v gate/rtl/lib/ust_fp_add.v gate/rtl/lib/ust_fp_mul.v gate/rtl/lib/ust_cmul.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/chol/ust_chol.v
prep -top ust_chol
opt_clean

# the solver's blocks below the top are identical on both sides and kept as black boxes, so the
# proof covers the completion logic of ust_chol, where the mutated default pick stands; the pick
# and the retire condition are left unmatched so that each partition sees both
[match ust_chol]
gold-nomatch *chol_retire*
gate-nomatch *chol_retire*

# Each bit of the engines' sums and the diagonal rows makes a partition of its own, and one sby run
# per bit would not finish within the time-out, so these are merged by net.
[partition *]
merge /^(chol_eng_sum0|g_engine\[0\]\.engine_sum)$/
merge /^g_engine\[[12]\]\.engine_sum$/
merge /^g_diag\[0\]\.(diag_row|lane)$/
merge /^g_diag\[1\]\.(diag_row|lane)$/
merge /^g_diag\[2\]\.(diag_row|lane)$/
merge /^(chol_eng_ld_diag|scan)$/

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
