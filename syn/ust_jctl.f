+incdir+../rtl/include
-F ../rtl/jev/ctl/ctl.f
