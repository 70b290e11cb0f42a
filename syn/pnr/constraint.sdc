# Starboard-BPU layout constraints

# Clock at 333 MHz in picoseconds
set clk_period 3000
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Clock the surrounding core's flops at the ports
# Those flops hang on the same clock tree as the unit's own, so from CTS on the
# ports are timed against this virtual clock, which arrives one insertion delay
# after the edge at the clock pin. The flow repairs hold at both corners against
# this one figure. The 270 ps is the insertion delay at BC of a flop of sbp_btb
# (271 ps at s3_line_q), and 118 ps, taken from a table macro of sbp_ittage,
# left the hold repair of sbp_tage over the buffer limit. Against a unit with a
# faster tree the BC hold slack of its input paths is optimistic by the
# difference (Synthesis and layout, Layout flow). It is given as a source
# latency, which holds when the flow propagates every clock after CTS.
set clk_tree_latency 270
create_clock -name clk_core -period $clk_period
set_clock_latency -source $clk_tree_latency [get_clocks clk_core]

# Budget the logic outside the ports
# The surrounding core may spend up to 20% of the cycle on either side of a
# port and holds its flops at least 100 ps after the edge. Every port gets the
# same budget against both clocks.
set io_max [expr {0.2 * $clk_period}]
set io_min 100
set data_inputs [all_inputs -no_clocks]

foreach clock {clk_i clk_core} {
  set_input_delay  -max $io_max -clock $clock -add_delay $data_inputs
  set_input_delay  -min $io_min -clock $clock -add_delay $data_inputs
  set_output_delay -max $io_max -clock $clock -add_delay [all_outputs]
  set_output_delay -min $io_min -clock $clock -add_delay [all_outputs]
}

# Time the ports against the ideal clock until CTS
# The clock pins see no tree before CTS, so the port delays of the virtual
# clock stay false until then. The flow writes this file out again after every
# step, so a condition here cannot follow the stage. The CTS hook removes the
# port delays of clk_i and these exceptions before CTS repairs timing.
set_false_path -from [get_clocks clk_core]
set_false_path -to [get_clocks clk_core]

# Drive and load the ports with a small buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Leave the reset pins untimed until the reset tree exists
# The reset nets are unbuffered until placement repairs them, so recovery and
# removal before then would only measure the missing tree. The CTS hook removes
# this exception as well, and every later step times recovery and removal.
set_false_path -to [all_registers -async_pins]
