[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/small gold/rtl/lib/ust_bf_to_fp.v gold/rtl/lib/ust_fp_widen.v gold/rtl/dma/ust_dma_walk.v gold/rtl/dma/ust_dma_burst.v gold/rtl/dma/ust_dma_load.v wrap_dma_load.v
prep -top wrap_dma_load
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/small gate/rtl/lib/ust_bf_to_fp.v gate/rtl/lib/ust_fp_widen.v gate/rtl/dma/ust_dma_walk.v gate/rtl/dma/ust_dma_burst.v gate/rtl/dma/ust_dma_load.v wrap_dma_load.v
prep -top wrap_dma_load
flatten
opt_clean

# The same job on the small build, where a beat fills 4 of the 8 lanes. The load's mask and
# write data registers are left unmatched, so the partitions of the masked write data hold both
# registers and see that the mask never enables a lane past one beat. Of the load's own nets only
# its other registers are matched, which keeps the partitions few.
[match *]
gold-nomatch /(load_mask|load_wdata|g_seen\..*)/
gate-nomatch /(load_mask|load_wdata|g_seen\..*)/
gold-nomatch /u_load\.(?!(dma_rd_state|dma_rd_cmd|dma_rd_base|dma_rd_buf|dma_rd_rows|dma_rd_rows_last|dma_rd_cols|dma_rd_elems|dma_rd_err_acc|dma_rbeat_s1|dma_rbeat_valid_s1|dma_rbeat_hdr_s1|dma_rbeat_hidx_s1|dma_hdr_count|dma_hexp|dma_load_end|dma_rd_valid_s2|dma_rd_desc_s2|dma_rd_row_s2|dma_rd_col_s2|dma_rd_mask_s2|dma_lanes_s2|dma_exp_s2|dma_rd_last_s2|dma_load_last_s3|u_rgen\..*|u_rd_walk\..*)$).*/
gate-nomatch /u_load\.(?!(dma_rd_state|dma_rd_cmd|dma_rd_base|dma_rd_buf|dma_rd_rows|dma_rd_rows_last|dma_rd_cols|dma_rd_elems|dma_rd_err_acc|dma_rbeat_s1|dma_rbeat_valid_s1|dma_rbeat_hdr_s1|dma_rbeat_hidx_s1|dma_hdr_count|dma_hexp|dma_load_end|dma_rd_valid_s2|dma_rd_desc_s2|dma_rd_row_s2|dma_rd_col_s2|dma_rd_mask_s2|dma_lanes_s2|dma_exp_s2|dma_rd_last_s2|dma_load_last_s3|u_rgen\..*|u_rd_walk\..*)$).*/

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
