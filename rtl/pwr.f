core/sbp_pwr_pkg.sv
core/sbp_pwr_filter.sv
core/sbp_pwr.sv
