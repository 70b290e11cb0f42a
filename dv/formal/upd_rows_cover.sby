# Full buffers and a full queue, reached from reset
#
# Engine: bounded cover by smtbmc with yices, to a depth of 12. UpdFullRows_C
# needs a full queue with every buffer row valid, which is first reached at
# step 11.
#
# Size as in upd_drain.sby (queue of 2 slots, 2 write-back buffer rows per
# lane, every lane), without the abstraction, so each trace is one the design
# can run.

[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SBP_FORMAL -G BufferRows=2 -I . sbp_pkg.sv sbp_hash_pkg.sv sbp_upd_pkg.sv sbp_upd_wbb.sv sbp_upd_decode.sv sbp_upd_queue.sv sbp_upd.sv sbp_upd_drain_props.sv sbp_upd_formal.sv --top sbp_upd_formal
prep -top sbp_upd_formal
flatten
chformal -assert -remove
chformal -cover -remove c:*UpdFullDrain_C
select -assert-min 1 t:$check r:FLAVOR=cover %i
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
../../rtl/sva/sbp_upd_drain_props.sv
sbp_upd_formal.sv
