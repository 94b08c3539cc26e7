# Without the buffers that eqy inserts between aliases, each slice of the write pipeline that the
# trackers name stays inside its register's partition, which keeps the job near a hundred
# partitions instead of over two thousand.
[options]
insbuf off

# the blocks below ust_mem are identical on both sides and kept as black boxes, so every port of
# ust_mem and every input of those blocks is compared
[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/build/large gold/rtl/lib/ust_fp_narrow.v gold/rtl/lib/ust_fp_widen.v gold/rtl/mem/ust_mem_addr.v gold/rtl/mem/ust_mem_rot.v gold/rtl/mem/ust_mem_region.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/mem/ust_mem.v
prep -top ust_mem
opt_clean

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/build/large gate/rtl/lib/ust_fp_narrow.v gate/rtl/lib/ust_fp_widen.v gate/rtl/mem/ust_mem_addr.v gate/rtl/mem/ust_mem_rot.v gate/rtl/mem/ust_mem_region.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/mem/ust_mem.v
prep -top ust_mem
opt_clean

# The clear and write flags of the trackers and the trackers themselves are left unmatched, as the
# flag with the mutated reset value must not be cut. The partition of mem_vexp then holds both
# flag pipelines from reset, and sees that the extra clear after reset lands on a tracker that is
# still zero, with no write in flight. Only the trackers' data registers and the rotator's pins
# are matched inside g_vexp.
[match ust_mem]
gold-nomatch /^g_vexp\[[01]\]\.(?!(vexp_col_s1|vexp_major_s1|vexp_tree_s2|vexp_row_s2|vexp_col_s2|vexp_major_s2|vexp_upd_s3|vexp_bank_max|vexp_row_exp|u_vexp_rot)$).*/
gate-nomatch /^g_vexp\[[01]\]\.(?!(vexp_col_s1|vexp_major_s1|vexp_tree_s2|vexp_row_s2|vexp_col_s2|vexp_major_s2|vexp_upd_s3|vexp_bank_max|vexp_row_exp|u_vexp_rot)$).*/

# each bit of these buses would make a partition of its own
[partition ust_mem]
merge /^g_vexp\[[01]\]\.vexp_bank_max$/
merge /^g_vexp\[[01]\]\.vexp_tree_s2$/
merge /^g_vexp\[[01]\]\.vexp_row_s2$/
merge /^(mem_vexp|g_vexp\[[01]\]\.vexp_upd_s3)$/
merge /^(mem_memw_lane_pack|mem_memw_bank_wide|mem_memw_bank_mask)$/
merge /^(mem_dma_narrow|mem_dma_bank_data|mem_dma_bank_mask|mem_dma_lane_pack)$/

# PDR through sby, as k-induction with smtbmc took about four minutes on each wide read data
# register and the job did not finish within the time-out
[strategy pdr]
use sby
engine abc pdr
