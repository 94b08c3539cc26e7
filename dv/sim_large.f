-F ../rtl/ust_large.f
-F ../rtl/ram/sim/sim.f
-F checkers/checkers.f
