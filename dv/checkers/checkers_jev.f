-F jang/jang.f
-F jout/jout.f
-F jmem/jmem.f
-F jrot/jrot.f
-F jseq/jseq.f
-F jdma/jdma.f
-F jctl/jctl.f
