ust_jev_mul.v
-F ang/ang.f
-F out/out.f
-F mem/mem.f
-F rot/rot.f
-F seq/seq.f
-F dma/dma.f
-F ctl/ctl.f
-F top/top.f
