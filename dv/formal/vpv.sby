[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SBP_FORMAL -I . sbp_pkg.sv sbp_vp_pkg.sv sbp_vpv.sv sbp_vpv_props.sv sbp_vpv_formal.sv --top sbp_vpv_formal
prep -top sbp_vpv_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/include/sbp_assert.svh
../../rtl/include/sbp_props.svh
../../rtl/pkg/sbp_pkg.sv
../../rtl/pkg/sbp_vp_pkg.sv
../../rtl/core/sbp_vpv.sv
../../rtl/sva/sbp_vpv_props.sv
sbp_vpv_formal.sv
