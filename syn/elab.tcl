# Elaboration checks

set filelist rtl/sbp.f
set top sbp_top
set workdir [expr {[info exists ::env(SBP_ELAB_DIR)] ? $::env(SBP_ELAB_DIR) : "build/infra"}]
set latch_cells {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*}

# Check that the clock-gate wrapper holds exactly its one enable latch
puts "elab: checking the clock-gate wrapper"
yosys read_slang -I rtl/include rtl/prim/sbp_clock_gate.sv --top sbp_clock_gate
yosys hierarchy -top sbp_clock_gate
yosys proc
yosys select -assert-count 1 {*}$latch_cells
yosys design -reset

# Read the whole design with the clock gates as black boxes
puts "elab: reading $filelist with top $top"
yosys read_slang -F $filelist --top $top --blackboxed-module sbp_clock_gate
yosys hierarchy -top $top -check
yosys proc
yosys opt_clean

# Fail on any other latch
puts "elab: checking for latches"
yosys select -list {*}$latch_cells
yosys select -assert-none {*}$latch_cells

# Fail on nets that nothing drives
# The frontend ties an undriven variable to x, so look for x constants
# connected straight to a net rather than through a cell.
puts "elab: checking for undriven nets"
file mkdir $workdir
yosys write_rtlil $workdir/elab.il
set undriven 0
set netlist [open $workdir/elab.il r]
while {[gets $netlist line] >= 0} {
  if {[regexp {^  connect } $line] && [regexp {[0-9]+'[01xz]*x} $line]} {
    puts "elab: undriven: [string range $line 10 200]"
    incr undriven
  }
}
close $netlist
if {$undriven > 0} {
  error "elab: $undriven connections are driven by x"
}

# Fail on combinational loops and multiply driven nets
puts "elab: checking for loops and conflicting drivers"
yosys check -assert
puts "elab: no findings"
