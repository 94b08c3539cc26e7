+incdir+include
-F lib/lib.f
-F ram/ram.f
-F jev/jev.f
