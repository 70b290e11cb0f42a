pkg/sbp_hash_pkg.sv
