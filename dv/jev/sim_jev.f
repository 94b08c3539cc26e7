-F ../../rtl/ust_jev.f
-F ../../rtl/ram/sim/sim.f
