+incdir+../rtl/include
-F ../rtl/lib/lib.f
../rtl/jev/ust_jev_mul.v
-F ../rtl/jev/ang/ang.f
