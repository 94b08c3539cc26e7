[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/build/large gold/rtl/lib/ust_bf_to_fp.v gold/rtl/lib/ust_fp_widen.v gold/rtl/lib/ust_fp_to_bf.v gold/rtl/dma/ust_dma_walk.v gold/rtl/dma/ust_dma_burst.v gold/rtl/dma/ust_dma_load.v gold/rtl/dma/ust_dma_store.v gold/rtl/dma/ust_dma.v wrap_dma_load.v
prep -top wrap_dma_load
memory_map
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/build/large gate/rtl/lib/ust_bf_to_fp.v gate/rtl/lib/ust_fp_widen.v gate/rtl/lib/ust_fp_to_bf.v gate/rtl/dma/ust_dma_walk.v gate/rtl/dma/ust_dma_burst.v gate/rtl/dma/ust_dma_load.v gate/rtl/dma/ust_dma_store.v gate/rtl/dma/ust_dma.v wrap_dma_load.v
prep -top wrap_dma_load
memory_map
opt_clean

# k-induction through sby, as the base case of the sat strategy has no model once a partition
# holds a register without an initial value
[strategy sby]
use sby
