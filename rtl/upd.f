core/sbp_upd_pkg.sv
core/sbp_upd_wbb.sv
core/sbp_upd_decode.sv
core/sbp_upd_queue.sv
core/sbp_upd.sv
