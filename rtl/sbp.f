+incdir+include
pkg/sbp_pkg.sv
prim/sbp_reset_sync.sv
prim/sbp_clock_gate.sv
prim/sbp_sram_sp.sv
prim/sbp_rf_1r1w.sv
-F fe.f
-F ftq.f
-F tbl.f
-F upd.f
-F vp.f
-F pwr.f
core/sbp_top.sv
core/sbp_top_sva.sv
sva/sbp_bank_port_props.sv
sva/sbp_ftq_props.sv
sva/sbp_upd_drain_props.sv
sva/sbp_upd_props.sv
sva/sbp_upd_queue_props.sv
sva/sbp_vpv_props.sv
