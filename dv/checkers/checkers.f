-F mem/mem.f
-F mac/mac.f
-F chol/chol.f
-F user/user.f
-F pwr/pwr.f
-F ctl/ctl.f
-F dma/dma.f
-F top/top.f
