pkg/sbp_hash_pkg.sv
core/sbp_bank_port.sv
core/sbp_btb.sv
core/sbp_tage.sv
core/sbp_ittage.sv
