# Drain of the update queue and the buffer row rules, unbounded
#
# Engine: k-induction by smtbmc with yices, to a depth of 4. Every property
# of the drain checker, the queue checker and the acceptance checker is
# proved, with the lane wait bounds (LaneWait_A) assumed. Those bounds are
# proved on the same model by upd_wait.sby.
#
# Size: queue of 2 slots, 2 write-back buffer rows per lane, every lane.
# The row contents and the results of the apply functions are replaced by
# free values, which only adds behaviour.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SBP_FORMAL -G BufferRows=2 -I . sbp_pkg.sv sbp_hash_pkg.sv sbp_upd_pkg.sv sbp_upd_wbb.sv sbp_upd_decode.sv sbp_upd_queue.sv sbp_upd.sv sbp_upd_drain_props.sv sbp_upd_props.sv sbp_upd_queue_props.sv sbp_upd_formal.sv --top sbp_upd_formal
prep -top sbp_upd_formal
flatten
abstract -value w:u_upd.btb_result w:u_upd.g_tage[*].g_lane.result w:u_upd.u_bim_wbb.op_line_i w:u_upd.g_itt[*].u_itt_wbb.op_line_i w:*line_q
chformal -cover -remove
chformal -assert2assume c:*LaneWait_A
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
../../rtl/sva/sbp_upd_drain_props.sv
../../rtl/sva/sbp_upd_props.sv
../../rtl/sva/sbp_upd_queue_props.sv
sbp_upd_formal.sv
