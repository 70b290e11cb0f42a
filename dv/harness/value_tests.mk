# Top-level tests of stale value entries
HARNESS_TESTS += top_value_stale_drop top_value_stale_stall

# Top-level test of the value sweep that setting VP_EN starts while the block is idle
HARNESS_TESTS += top_value_idle_resweep
