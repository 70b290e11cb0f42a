# Timing report after synthesis or floorplan

set stage [expr {[info exists ::env(SBP_STAGE)] ? $::env(SBP_STAGE) : "2_1_floorplan"}]
source $::env(SCRIPTS_DIR)/load.tcl
load_design $stage.odb $stage.sdc

set report_file $::env(REPORTS_DIR)/sbp_timing_$stage.rpt
set top $::env(DESIGN_NAME)

proc say { text } {
  global report
  puts $report $text
  puts $text
}

# List every timing start and end pin once with its name
proc pin_table { pins } {
  set table {}
  foreach pin $pins {
    lappend table [list [get_full_name $pin] $pin]
  }
  return $table
}

set macros [get_cells -hierarchical -filter {ref_name =~ fake*} *]
set macro_inputs {}
set macro_outputs {}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro] {
    if { [get_property $pin direction] == "output" } {
      lappend macro_outputs $pin
    } elseif { ![string match *clk [get_property $pin lib_pin_name]] } {
      lappend macro_inputs $pin
    }
  }
}
set end_table [pin_table [concat [all_registers -data_pins] $macro_inputs]]
set start_table [pin_table [concat [all_registers -output_pins] $macro_outputs]]

proc match_pins { table pattern } {
  set pins {}
  foreach entry $table {
    if { [string match $pattern [lindex $entry 0]] } {
      lappend pins [lindex $entry 1]
    }
  }
  return $pins
}

# Report the worst setup path of one class, or say that it has no pins
proc path_class { name from_pattern to_pattern } {
  global report_file
  set args [list -path_delay max -group_path_count 1 -format full -fields {fanout} -digits 1]
  if { $from_pattern != "" } {
    set from [match_pins $::start_table $from_pattern]
    if { [llength $from] == 0 } {
      say "class $name: no startpoints match $from_pattern"
      return
    }
    lappend args -from $from
  }
  set to [match_pins $::end_table $to_pattern]
  if { [llength $to] == 0 } {
    say "class $name: no endpoints match $to_pattern"
    return
  }
  lappend args -to $to
  say "class $name: from {$from_pattern} to {$to_pattern}"
  puts $::report ""
  close $::report
  report_checks {*}$args >> $report_file
  set ::report [open $report_file a]
}

set report [open $report_file w]

# Summarize setup at the slow corner and hold at the fast corner
say "design $top at $stage"
say "setup worst slack [format %.1f [sta::worst_slack -max]] ps"
say "setup total negative slack [format %.1f [sta::total_negative_slack -max]] ps"
say "setup failing endpoints [sta::endpoint_violation_count max]"
say "hold worst slack [format %.1f [sta::worst_slack -min]] ps"
say "hold failing endpoints [sta::endpoint_violation_count min]"
say "registers [llength [all_registers -cells]]"
say "macros [llength $macros]"

# List the worst setup endpoints
puts $report ""
close $report
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format summary -digits 1 >> $report_file
set report [open $report_file a]

# Report the reset synchronizer as a start, then leave it out of every later report
# A unit that uses the synchronized reset as data sees the whole unbuffered
# reset net on that path, which hides every other failure in the list above.
# A false path through the synchronizer outputs is used instead of a -from
# list of every other start, which makes each report search the whole design
# again. Register outputs are not valid -from points, so it goes -through.
path_class reset_as_data u_reset_sync* *
set reset_starts [match_pins $start_table u_reset_sync*]
if { [llength $reset_starts] > 0 } {
  set_false_path -through $reset_starts
}

# List the worst endpoints again without the reset synchronizer
say "class without_reset_sync: from {} to {*}"
close $report
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format summary -digits 1 >> $report_file
report_checks -path_delay max -group_path_count 1 -format full \
  -fields {fanout} -digits 1 >> $report_file
set report [open $report_file a]

# Report the known risks and the worst path into each unit
if { $top == "sbp_top" } {
  path_class s1_loop_pc u_pipe/s1_pc_q* u_pipe/s1_pc_q*
  path_class s1_loop_ubtb u_ubtb/* u_pipe/s1_pc_q*
  path_class s1_fold_advance "" u_hist/folds_*
  path_class s1_index_hash u_pipe/s1_pc_q* u_*/*u_macro/*
  path_class s1_index_hash_folds u_hist/folds_* u_*/*u_macro/*
  path_class redirect_to_folds u_ftq/* u_hist/folds_*
  path_class redirect_to_pc u_ftq/* u_pipe/s1_pc_q*
  path_class s3_override_pc u_pipe/s3_q* u_pipe/s1_pc_q*
  path_class s3_tables_to_pc u_t* u_pipe/s1_pc_q*
  path_class s3_to_ftq u_pipe/s3_q* u_ftq/*
  path_class value_s3 "" u_vp/*s4*
  path_class value_s4 u_vp/*s4* u_vp/*s5*
  path_class value_s5 u_vp/*s5* *
}

# Take the units from the endpoint names, because the netlist is read flat
set units {}
foreach entry $end_table {
  set name [lindex $entry 0]
  set parts [split $name /]
  if { [llength $parts] > 2 } {
    lappend units [lindex $parts 0]
  }
}
foreach unit [lsort -unique $units] {
  # Match generate block indices literally, not as glob brackets
  path_class unit_$unit "" [string map {[ \\[ ] \\]} $unit]/*
}

close $report
