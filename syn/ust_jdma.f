+incdir+../rtl/include
-F ../rtl/lib/lib.f
-F ../rtl/jev/dma/dma.f
