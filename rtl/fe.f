core/sbp_pipe.sv
core/sbp_ubtb_hints.sv
core/sbp_ubtb.sv
core/sbp_hist.sv
