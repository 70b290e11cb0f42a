# Starboard-BPU timing constraints

# Clock at 333 MHz in picoseconds
set clk_period 3000
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Budget the logic outside the ports
# The surrounding core may spend up to 20% of the cycle on either side of a
# port and holds its flops at least 100 ps after the edge.
set io_max [expr {0.2 * $clk_period}]
set io_min 100
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock clk_i $data_inputs
set_input_delay  -min $io_min -clock clk_i $data_inputs
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]

# Drive and load the ports with a small buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Leave the reset pins untimed before placement
# The asynchronous reset and clear pins are false paths until the reset tree
# is built, because the reset nets are unbuffered before placement and their
# recovery and removal figures would only describe the missing tree.
set_false_path -to [all_registers -async_pins]
