core/sbp_pwr_pkg.sv
core/sbp_pwr.sv
