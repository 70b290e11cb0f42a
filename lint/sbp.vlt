`verilator_config

// Shared package: its parameters, fields and helpers serve every unit, so a
// build of one unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*pkg/sbp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*pkg/sbp_pkg.sv" -match "*function variable*"

// The BTB slot fields 'near' and 'far' are C++ words only, and Verilator renames
// them in the generated model
lint_off -rule SYMRSVDWORD -file "*pkg/sbp_pkg.sv" -match "*'near'*"
lint_off -rule SYMRSVDWORD -file "*pkg/sbp_pkg.sv" -match "*'far'*"

// Assertion macros sample the reset in 'disable iff', which Verilator sees as
// a synchronous use of the reset port that also clears flops asynchronously
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_ni'*"

// The synchronizer shifts its stages synchronously and its last stage resets
// the design asynchronously, which is the purpose of the wrapper
lint_off -rule SYNCASYNCNET -file "*prim/sbp_reset_sync.sv" -match "*sync_q*"
