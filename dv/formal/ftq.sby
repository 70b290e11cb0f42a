[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SBP_FORMAL -I . sbp_pkg.sv sbp_ftq_pkg.sv sbp_rf_1r1w.sv sbp_ftq_retire.sv sbp_ftq_redirect.sv sbp_ftq.sv sbp_ftq_props.sv sbp_ftq_formal.sv --top sbp_ftq_formal
prep -top sbp_ftq_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/include/sbp_assert.svh
../../rtl/include/sbp_props.svh
../../rtl/pkg/sbp_pkg.sv
../../rtl/prim/sbp_rf_1r1w.sv
../../rtl/core/sbp_ftq_pkg.sv
../../rtl/core/sbp_ftq_retire.sv
../../rtl/core/sbp_ftq_redirect.sv
../../rtl/core/sbp_ftq.sv
../../rtl/sva/sbp_ftq_props.sv
sbp_ftq_formal.sv
