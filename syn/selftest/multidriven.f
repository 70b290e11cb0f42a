+incdir+../../rtl/include
../../rtl/prim/sbp_clock_gate.sv
multidriven.sv
