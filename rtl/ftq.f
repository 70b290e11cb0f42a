core/sbp_ras.sv
core/sbp_ftq_pkg.sv
core/sbp_ftq_retire.sv
core/sbp_ftq_redirect.sv
core/sbp_ftq.sv
