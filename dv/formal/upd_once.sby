# Every accepted update record applied exactly once, unbounded
#
# Engine: abc pdr. Size: queue of 2 slots, write-back buffers at full size
# (4 rows per lane), every lane, no abstraction.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SBP_FORMAL -I . sbp_pkg.sv sbp_hash_pkg.sv sbp_upd_pkg.sv sbp_upd_wbb.sv sbp_upd_decode.sv sbp_upd_queue.sv sbp_upd.sv sbp_upd_props.sv sbp_upd_queue_props.sv sbp_upd_formal.sv --top sbp_upd_formal
prep -top sbp_upd_formal
flatten
select -assert-min 1 t:$check r:FLAVOR=assert %i
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/sbp_assert.svh
../../rtl/include/sbp_props.svh
../../rtl/pkg/sbp_pkg.sv
../../rtl/pkg/sbp_hash_pkg.sv
../../rtl/core/sbp_upd_pkg.sv
../../rtl/core/sbp_upd_wbb.sv
../../rtl/core/sbp_upd_decode.sv
../../rtl/core/sbp_upd_queue.sv
../../rtl/core/sbp_upd.sv
../../rtl/sva/sbp_upd_props.sv
../../rtl/sva/sbp_upd_queue_props.sv
sbp_upd_formal.sv
