# Time the built clock tree

# Propagate the clocks in the written constraints
# Every later step reads the constraints that CTS writes, so the clock
# latencies of the tree are kept from here on.
set_propagated_clock [all_clocks]
