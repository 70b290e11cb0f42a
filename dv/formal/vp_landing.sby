[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SBP_FORMAL -I . sbp_pkg.sv sbp_vp_pkg.sv sbp_vp_landing_formal.sv --top sbp_vp_landing_formal
prep -top sbp_vp_landing_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/pkg/sbp_pkg.sv
../../rtl/pkg/sbp_vp_pkg.sv
sbp_vp_landing_formal.sv
