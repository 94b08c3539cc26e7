[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/mac/ust_mac_drain.v wrap_drain.v
prep -top wrap_drain
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/mac/ust_mac_drain.v wrap_drain.v
prep -top wrap_drain
flatten
opt_clean

# the drain's registers other than drn_valid_s1 and the write mask and data are matched, so the
# partitions of these and of the masked write data reach back to the assumption in wrap_drain
[match *]
gold-nomatch /(drained_q|drain_mask|drain_wdata|job_l_fit|g_seen\..*)/
gate-nomatch /(drained_q|drain_mask|drain_wdata|job_l_fit|g_seen\..*)/
gold-nomatch /u_drain\.(?!(drn_full|drn_row|drn_group|drn_shift|drn_slot|drn_bank|drn_row_s1|drn_shift_s1|mac_bank_busy|mac_memw_req|mac_memw_we|mac_memw_region|mac_memw_buf|mac_memw_col|mac_memw_major|mac_memw_minor|mac_hv_rows)$).*/
gate-nomatch /u_drain\.(?!(drn_full|drn_row|drn_group|drn_shift|drn_slot|drn_bank|drn_row_s1|drn_shift_s1|mac_bank_busy|mac_memw_req|mac_memw_we|mac_memw_region|mac_memw_buf|mac_memw_col|mac_memw_major|mac_memw_minor|mac_hv_rows)$).*/

# The assumption in wrap_drain is discharged by 12_mac.sby (drn_valid_s1 only while ust_mac is
# busy) and 12_ctl.sby (ctl_job_l at most L_max while the array is busy), which mutants.py runs
# after this job.

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
