# Clock uncertainty once the clock tree exists

# Drop the skew estimate, because the propagated clock now carries the computed
# skew. Setup keeps the 25 ps of jitter, and both checks keep 15 ps, about 3
# percent of the tree's insertion delay, for on-chip variation that the corner
# libraries do not model.
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]
