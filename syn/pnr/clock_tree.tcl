# clock uncertainty with propagated clocks
# The tree's skew is now in the timing, so setup keeps the 25 ps of jitter alone and hold a
# margin of 10 ps. Every later stage reads these from the written constraints.
set_clock_uncertainty -setup 25 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]
