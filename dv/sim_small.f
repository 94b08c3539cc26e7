-F ../rtl/ust_small.f
-F ../rtl/ram/sim/sim.f
-F checkers/checkers.f
