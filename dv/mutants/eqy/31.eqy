[gold]
read_verilog -sv -Ifour -Igold/rtl/include gold/rtl/ram/ust_ram_1r1w.v gold/rtl/chol/ust_chol_slots.v
prep -top ust_chol_slots
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -Ifour -Igate/rtl/include gate/rtl/ram/ust_ram_1r1w.v gate/rtl/chol/ust_chol_slots.v
prep -top ust_chol_slots
flatten
memory_map
opt_clean

# the mutated default address differs by design and goes straight into a RAM,
# so the RAMs are flattened in and the address and read enable are left
# unmatched, to be proved only through the reads they drive
[match ust_chol_slots]
gold-nomatch *slot_a_ra*
gold-nomatch *slot_a_re*
gold-nomatch *u_ram_a.rd_addr*
gold-nomatch *u_ram_a.rd_en*
gate-nomatch *slot_a_ra*
gate-nomatch *slot_a_re*
gate-nomatch *u_ram_a.rd_addr*
gate-nomatch *u_ram_a.rd_en*

# Each bit of the RAM data makes a partition of its own, and one sby run per bit would not finish
# within the time-out, so the data bits of each RAM are merged into one partition.
[partition *]
merge /^(g_slot\[0\]\.u_ram_a\.(rd|wr)_data|slot_a_data\[0\])$/
merge /^(g_slot\[0\]\.u_ram_x\.(rd|wr)_data|slot_x_data\[0\])$/
merge /^(g_slot\[1\]\.u_ram_a\.(rd|wr)_data|slot_a_data\[1\])$/
merge /^(g_slot\[1\]\.u_ram_x\.(rd|wr)_data|slot_x_data\[1\])$/
merge /^(g_slot\[2\]\.u_ram_a\.(rd|wr)_data|slot_a_data\[2\])$/
merge /^(g_slot\[2\]\.u_ram_x\.(rd|wr)_data|slot_x_data\[2\])$/
merge /^(g_slot\[3\]\.u_ram_a\.(rd|wr)_data|slot_a_data\[3\])$/
merge /^(g_slot\[3\]\.u_ram_x\.(rd|wr)_data|slot_x_data\[3\])$/
merge /^(col|g_slot\[[0-9]\]\.owner)$/

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value. One step of induction proves each partition, because
# every register ends at a matched net, and a partition left open goes on to five steps.
[strategy step]
use sby
depth 1

[strategy deep]
use sby
