core/sbp_ras.sv
core/sbp_ftq.sv
