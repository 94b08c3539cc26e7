+incdir+../rtl/include
-F ../rtl/lib/lib.f
-F ../rtl/jev/ang/ang.f
