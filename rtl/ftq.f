core/sbp_ras.sv
core/sbp_ftq_retire.sv
core/sbp_ftq.sv
