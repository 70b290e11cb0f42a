pkg/sbp_vp_pkg.sv
core/sbp_vp_pattern.sv
core/sbp_vp_store.sv
core/sbp_vp_record.sv
core/sbp_vp_trainq.sv
core/sbp_vp.sv
core/sbp_vpv.sv
