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

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
