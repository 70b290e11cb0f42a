# Layout report of one routed top

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/sbp_layout.rpt w]

proc say { text } {
  global report
  puts $report $text
  puts $text
}

# Count the logic cells and macros, leaving out fill, tap and end cells
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { $type == "BLOCK" } {
    incr macros
  } elseif { [string match CORE* $type] && $type != "CORE_SPACER" && $type != "CORE_WELLTAP" } {
    incr cells
  }
}
say "cells $cells"
say "macros $macros"

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
say "unrouted_nets $unrouted"

# Report the worst slack of each check at its corner
say "setup_wns_wc [format %.1f [sta::worst_slack -max -corner WC]]"
say "hold_wns_bc [format %.1f [sta::worst_slack -min -corner BC]]"
say "setup_wns_bc [format %.1f [sta::worst_slack -max -corner BC]]"
say "hold_wns_wc [format %.1f [sta::worst_slack -min -corner WC]]"

# Report recovery and removal on the reset pins at both corners
# A corner with no timed path to a reset pin writes no line, and the summary
# fails the run on the missing figure.
foreach {name delay corner} {
  recovery_wns_wc max WC removal_wns_wc min WC recovery_wns_bc max BC removal_wns_bc min BC
} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -to [all_registers -async_pins] -group_path_count 1] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst != "" } {
    say "$name [format %.1f $worst]"
  }
}
close $report

# Give the worst paths, including recovery and removal at the reset pins
set paths $::env(REPORTS_DIR)/sbp_layout_paths.rpt
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1 > $paths
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1 >> $paths
report_checks -path_delay max -corner BC -format full_clock_expanded -digits 1 >> $paths
report_checks -path_delay min -corner WC -format full_clock_expanded -digits 1 >> $paths
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -to [all_registers -async_pins] -digits 1 >> $paths
  report_checks -path_delay min -corner $corner -to [all_registers -async_pins] -digits 1 >> $paths
}
report_check_types -max_slew -max_capacitance -violators >> $paths
