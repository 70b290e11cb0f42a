pkg/sbp_hash_pkg.sv
core/sbp_btb.sv
