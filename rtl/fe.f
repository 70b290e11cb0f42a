core/sbp_pipe.sv
core/sbp_ubtb.sv
core/sbp_hist.sv
