core/sbp_upd_pkg.sv
core/sbp_upd_wbb.sv
core/sbp_upd.sv
