[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/ram/ust_ram_1p.v gold/rtl/ram/ust_ram_1r1w.v gold/rtl/ram/ust_ram_2r1w.v gold/rtl/ram/sim/fakeram7_128x64.v gold/rtl/ram/sim/fakeram7_256x32.v gold/rtl/ram/sim/fakeregfile_128x64.v gold/rtl/ram/sim/fakeregfile_32x46.v gold/rtl/ram/sim/fakeregfile_64x64.v gold/rtl/mem/ust_mem_region.v wrap_gram.v
prep -top wrap_gram
memory_map
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/ram/ust_ram_1p.v gate/rtl/ram/ust_ram_1r1w.v gate/rtl/ram/ust_ram_2r1w.v gate/rtl/ram/sim/fakeram7_128x64.v gate/rtl/ram/sim/fakeram7_256x32.v gate/rtl/ram/sim/fakeregfile_128x64.v gate/rtl/ram/sim/fakeregfile_32x46.v gate/rtl/ram/sim/fakeregfile_64x64.v gate/rtl/mem/ust_mem_region.v wrap_gram.v
prep -top wrap_gram
memory_map
flatten
opt_clean

# The ports, the stored words and the read address registers are matched, except the address
# registers of bank 16, where the mutant adds a word. Left unmatched, they stay in the partitions of
# that bank's read data together with rd0_seen of wrap_gram, which shows that a lane read in the
# cycle before never holds the address of the added word.
[match *]
gold-nomatch /(?!(clk|wr_en|wr_row|wr_col|wr_data|rd0_en|rd0_row|rd0_col|rd0_data)$)(?!.*\.g_flop\.flop_mem\[[0-9]+\]$)(?!.*\.g_bank\[(?!16\])[0-9]+\]\..*\.copy_addr$).*/
gate-nomatch /(?!(clk|wr_en|wr_row|wr_col|wr_data|rd0_en|rd0_row|rd0_col|rd0_data)$)(?!.*\.g_flop\.flop_mem\[[0-9]+\]$)(?!.*\.g_bank\[(?!16\])[0-9]+\]\..*\.copy_addr$).*/

# The sat strategy is not used. Its base case has no solution once a partition holds a register
# without an initial value, so it passed a copy whose bank 16 stored a word at the wrong address.
[strategy simple]
use sby
