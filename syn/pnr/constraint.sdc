# Starboard-BPU layout constraints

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

# Leave the reset pins untimed until the reset tree exists
# The reset nets are unbuffered until placement repairs them, so recovery and
# removal before then would only measure the missing tree. The flow writes
# this file out again after every step, so a condition here cannot follow the
# stage. The CTS hook removes this exception before CTS repairs timing, and
# every later step times recovery and removal.
set_false_path -to [all_registers -async_pins]
