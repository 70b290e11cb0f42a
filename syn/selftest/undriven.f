+incdir+../../rtl/include
../../rtl/prim/sbp_clock_gate.sv
undriven.sv
