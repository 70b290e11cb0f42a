# Time the reset and clock trees from CTS onwards

# Remove the reset false path of the constraints
# Placement has buffered the reset nets by now, so CTS repairs recovery and
# removal through the real reset tree, and every later step reports them.
unset_path_exceptions -to [all_registers -async_pins]

# Move the port delays to the core clock
# CTS propagates the clocks, so the unit's flops see the insertion delay of
# the tree from here on. The surrounding core's flops see it too, and against
# the ideal clk_i every input would need a tree's worth of hold buffers. The
# port delays of clk_core carry the same budgets with the tree latency.
unset_input_delay -clock clk_i [all_inputs -no_clocks]
unset_output_delay -clock clk_i [all_outputs]
unset_path_exceptions -from [get_clocks clk_core]
unset_path_exceptions -to [get_clocks clk_core]

# Let the hold repair insert more buffers where a unit asks for it
# The flow stops the repair at 20 % of the instances. sbp_pipe has about 400
# output ports for 5,300 cells, and each output path needs two or three hold
# buffers against clk_core, so its repair reached that limit with hold met but
# short of the margin.
if { [info exists ::env(SBP_HOLD_BUFFER_PERCENT)] && $::env(SBP_HOLD_BUFFER_PERCENT) != "" } {
  rename repair_timing_helper sbp_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    sbp_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(SBP_HOLD_BUFFER_PERCENT)
  }
}
