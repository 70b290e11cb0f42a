# Clock pin placement

# Place the clock pin alone in the middle of the bottom edge
# Clock tree synthesis routes the clock net with wider wires than a signal, so
# a pin placed one track from the clock pin breaks the metal spacing rule. The
# pin placer keeps the other pins out of an interval around it.
set die [ord::get_die_area]
set pitch 0.048
set offset 0.012
set middle [expr {([lindex $die 0] + [lindex $die 2]) / 2.0}]
set clock_x [expr {$offset + $pitch * round(($middle - $offset) / $pitch)}]
set keep_out [expr {8 * $pitch}]

place_pin -pin_name clk_i -layer M5 -location [list $clock_x [lindex $die 1]] -force_to_die_boundary

set ::env(PLACE_PINS_ARGS) [concat $::env(PLACE_PINS_ARGS) -exclude \
  bottom:[expr {$clock_x - $keep_out}]-[expr {$clock_x + $keep_out}]]
