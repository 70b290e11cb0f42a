[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SBP_FORMAL -I . sbp_sram_sp.sv sbp_bank_port.sv sbp_bank_port_props.sv sbp_bank_port_formal.sv --top sbp_bank_port_formal
prep -top sbp_bank_port_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/include/sbp_assert.svh
../../rtl/include/sbp_props.svh
../../rtl/prim/sbp_sram_sp.sv
../../rtl/core/sbp_bank_port.sv
../../rtl/sva/sbp_bank_port_props.sv
sbp_bank_port_formal.sv
