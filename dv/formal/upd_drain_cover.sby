# A drain from full buffers and a full queue, reached from reset
#
# Engine: bounded cover by smtbmc with yices, checked at step 37 only (skip 37,
# depth 38). UpdFullDrain_C needs a full queue with every buffer row valid,
# first reached at step 11 (upd_rows_cover.sby), and then the 26 quiet cycles
# of the drain bound (12 D + 2 for D = 2), so step 37 is the first it can be
# reached in.
#
# Size as in upd_drain.sby (queue of 2 slots, 2 write-back buffer rows per
# lane, every lane), without the abstraction, so each trace is one the design
# can run.

[options]
mode cover
skip 37
depth 38
vcd off

[engines]
smtbmc yices

[script]
read_slang -D SBP_FORMAL -G BufferRows=2 -I . sbp_pkg.sv sbp_hash_pkg.sv sbp_upd_pkg.sv sbp_upd_wbb.sv sbp_upd_decode.sv sbp_upd_queue.sv sbp_upd.sv sbp_upd_drain_props.sv sbp_upd_formal.sv --top sbp_upd_formal
prep -top sbp_upd_formal
flatten
chformal -assert -remove
chformal -cover -remove c:*UpdFullRows_C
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
