-F ../rtl/ust_jev.f
-F ../rtl/ram/sim/sim.f
-F checkers/checkers_jev.f
