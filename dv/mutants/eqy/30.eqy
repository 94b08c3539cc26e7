[gold]
read_verilog -sv -Ifour -Igold/rtl/include gold/rtl/ram/ust_ram_1r1w.v gold/rtl/chol/ust_chol_slots.v
prep -top ust_chol_slots
memory_map
opt_clean

[gate]
read_verilog -sv -Ifour -Igate/rtl/include gate/rtl/ram/ust_ram_1r1w.v gate/rtl/chol/ust_chol_slots.v
prep -top ust_chol_slots
memory_map
opt_clean

# the mutated default address differs by design, so it and the read enable are
# left unmatched and proved only through the reads they drive
[match ust_chol_slots]
gold-nomatch *slot_x_ra*
gold-nomatch *slot_x_re*
gold-nomatch *slot_x_mac*
gate-nomatch *slot_x_ra*
gate-nomatch *slot_x_re*
gate-nomatch *slot_x_mac*

# loop indices
[partition ust_chol_slots]
name loop_index /^(col|g_slot\[[0-9]\]\.owner)$/

# Each bit of a RAM's read data is a partition of its own, and the start-up of one sby run
# per bit took most of the run time, so the read data of each RAM is proved in one partition
# with its register, and each word together with the alias that the read selects from.
[partition *u_ram_*]
name read_data /^(rd_data|g_flop\.g_data_reg\.flop_rdata)$/
merge /^g_flop\.flop_mem\[([0-9]+)\]$/ g_flop.flop_words[\1]

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value. One step of induction proves each partition, because
# every register ends at a matched net, and a partition left open goes on to five steps.
[strategy step]
use sby
depth 1

[strategy deep]
use sby
