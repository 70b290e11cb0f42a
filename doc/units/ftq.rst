Fetch target queue
==================

``sbp_ftq`` holds the 48 fetch blocks that are in flight between prediction and retire. A block is allocated when it leaves S1, receives its final prediction at S3, is handed to fetch in order, is corrected by predecode and backend redirects, collects its commit outcome and retires in order. The fields used every cycle are flops. Each field has its own flop array, and no array exceeds 4,096 bits. The predictor metadata, which is read only at retire, is kept in 64x64 register-file macros (``sbp_rf_1r1w``) placed side by side, as many as ``pred_meta_t`` needs (five for its 284 bits). The register files and the retire outputs are in ``sbp_ftq_retire``, the request register, the apply check and the corrections of a redirect are in ``sbp_ftq_redirect``, and the entry types shared by these modules are in ``sbp_ftq_pkg``.

The number of entries is the parameter ``Depth`` of ``sbp_ftq``, which defaults to ``FtqDepth`` of ``sbp_pkg`` (48). Any depth from 2 to 64 can be set, for example 4 or 6 for a formal proof. The index keeps the package width (``ftq_idx_t``) at every depth, and the allocation limit below is always ``Depth`` − 1. This chapter gives the figures for 48.

Indexes are handed out in increasing order modulo 48. The *head* is the oldest valid entry and the *tail* is the index the next allocation takes. The *age* of an index is its distance from the head, (*i* − head) mod 48.

Entry contents
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Field
     - Written
     - Storage
   * - Start PC
     - At allocation
     - 48 x 47 flops
   * - Prediction (end offset, straddle, taken, CFI offset, kind and size, push)
     - At allocation, then by an override or a redirect
     - 48 x 18 flops
   * - Predicted target
     - Same as the prediction
     - 48 x 47 flops
   * - History checkpoint
     - At allocation (``alloc_i.hist``)
     - 48 x 18 flops
   * - Slot predictions and RAS checkpoint
     - In every cycle the entry is in S3, including a cycle whose S3 write is killed
     - 48 x 44 flops
   * - Hints and BTB hit
     - By an S3 write that is not killed
     - 48 x 5 flops
   * - Commit outcome (two slots, any commit, highest committed offset, load seen)
     - By the commit lanes
     - 48 x 26 flops
   * - Committed targets of slot 0 and slot 1
     - By the commit lanes
     - two arrays of 48 x 47 flops
   * - Status bits (valid, offered, issued, S3 written, complete, mispredicted)
     - See below
     - 48 flops each
   * - Predictor metadata
     - By an S3 write that is not killed
     - 5 x ``sbp_rf_1r1w`` 64x64

Bit 0 of a PC is never stored.

Allocation
----------

The pipeline allocates the S1 block with ``alloc_valid_i`` and ``alloc_i`` at index ``tail_o``. ``alloc_ready_o`` comes straight from a flop. In every cycle it is:

* set while fewer than 47 entries are valid;
* with exactly 47 valid entries, set only when a redirect has been applied since the last allocation (the *spare* flag).

The 48th entry is therefore kept for the first block after a redirect, so a redirect to the youngest entry of a full queue still puts its corrected block on the fetch port two cycles after the backend request. A second redirect to the youngest entry before any block retires finds 48 valid entries, and its corrected block waits until the first retire. It is allocated in the cycle after that retire.

The flop is loaded at the end of the previous cycle. The count that each possible change would leave (a redirect, an accepted override, an allocation, or none) is formed from registers, each is compared with the limit once as it is and once less a retire, and the redirect, override, allocation and retire of the cycle only select one answer. The S1 fire, the table chip enables and the history advance never wait on a count compare.

An allocation is ignored in a cycle with a redirect or an accepted override. The pipeline never requests one in such a cycle, and an assertion checks this.

S3 write and override
---------------------

``s3_valid_i`` writes the final prediction of the block at ``s3_write_i.ftq_idx``. The write is *killed* when a redirect is applied in the same cycle. A write that is not killed sets the entry's S3-written bit and stores the hints, the BTB hit and the metadata. The slot predictions and the RAS checkpoint are stored whenever ``s3_valid_i`` or ``ctrl_i.s3_valid`` is set, even when the write is killed, because a later redirect of that entry needs them. The pipeline must therefore drive ``s3_write_i`` with the S3 block's slots and ``ras`` whenever S3 holds a block.

With ``s3_override_i`` (and no redirect) the override is *accepted*: the entry's prediction and target are replaced by ``s3_write_i.pred``, every younger entry is squashed and the tail becomes the S3 index + 1. Without an override, the stored prediction keeps the S1 values, so the fetch port never changes under a waiting block.

Fetch port
----------

Blocks are offered in index order. The offered block is the oldest valid entry that has not been transferred. When no such entry exists and a block is allocated in the cycle, the new block is offered in the same cycle from ``alloc_i`` (bypass). A transfer (``fetch_valid_o`` and ``fetch_ready_i``) marks the entry as issued. The block on the port stays stable while it waits for ``fetch_ready_i``, except in a cycle that raises a flush.

``fetch_flush_valid_o`` is raised in these cases:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Event
     - Flush index
     - Issue state after the cycle
   * - Redirect of entry *r*
     - *r* + 1
     - Younger entries are squashed.
   * - Accepted override of entry *s* that was issued, or that is on the port in that cycle
     - *s*
     - *s* is offered again with its new prediction.

Redirects
---------

Both request ports are registered in the cycle of the request (*t*). When both are valid, the backend request is kept and the predecode request is dropped, whatever their indexes. In cycle *t* + 1 the request is *applied* when all of these hold:

#. the named entry is valid at the start of *t* and was offered on the fetch port before *t*;
#. the entry is not squashed in *t* by a redirect applied in *t* to an older entry or by an override accepted in *t* for an older entry;
#. the entry does not retire in *t*;
#. the entry does not retire in *t* + 1.

The first three are registered in *t* as one flag, so the apply cycle only compares the request index with its own retire. An applied request drives ``redirect_valid_o`` and ``redirect_o`` in *t* + 1.

A request that fails any of them is *ignored*. In *t* + 1 ``redirect_valid_o`` stays low and ``perf_redirect_ignored_o`` pulses once (``REDIRECT_IGNORED`` counts it). Nothing else changes: no fetch flush is raised for it, no entry is squashed or rewritten, no misprediction is counted or marked, and the history, the return stack and the S1 PC are not restored. An entry that retired keeps its normal retire, and its update record one cycle later shows the entry as it was before the request. An entry that was squashed stays squashed, and the redirect or override that squashed it proceeds as if the request had not come.

Requests are brought to one form before they are applied.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Request
     - Offset *O*
     - Kind, taken
     - Target
   * - Backend
     - ``offset``
     - ``kind``, ``taken``
     - ``target``
   * - Backend with ``replay``
     - ``offset``
     - ``CFI_NONE``, not taken
     - ``target``
   * - Predecode, ``cfi_valid`` set
     - ``offset``
     - ``kind``, taken
     - ``target``, or ``ras_redirect_top_i`` for ``CFI_RET`` when ``ras_redirect_top_valid_i`` is set
   * - Predecode, ``cfi_valid`` clear
     - 15, and every slot counts as before *O*
     - ``CFI_NONE``, not taken, 2-byte
     - next window after the start PC

``redirect_o`` carries the source, index, start PC, *O*, kind, size, taken, replay, target, the entry's history checkpoint, the corrected history push and the RAS checkpoint. The slots and RAS checkpoint are taken from ``s3_write_i`` when the entry is in S3 in that cycle and from the entry otherwise. For a predecode return, ``redirect_o.target`` is the top that ``sbp_ras`` presents for the restored checkpoint, which depends combinationally on ``redirect_o.ras``. When that top is not valid (the restored stack is empty or the return stack is disabled), the correction's own ``target`` is used, so that no unwritten stack level reaches the fetch port. ``sbp_pipe`` loads ``redirect_o.target`` as it is, so this is the only place where the rule is applied.

Corrected history push
~~~~~~~~~~~~~~~~~~~~~~

The push is built from the entry's slot predictions in slot order:

#. Every valid slot of kind ``CFI_COND`` whose offset is below *O* pushes 0. For a predecode request the slot predicted taken is skipped, because predecode only corrects a predicted CFI that does not exist.
#. When the request kind is ``CFI_COND``, its taken bit is pushed last, whether the BTB held that branch or not.
#. At most two bits are pushed. When three would be pushed, the first zero is dropped, so the redirecting branch's bit always stays.

``bits[0]`` is pushed first, and unused bits are 0.

A predecode correction that arrives in the cycle in which S3 overrides the same block is applied after the override, in the next cycle. The block is then still waiting on the fetch port after the override's flush.

When an applied redirect names the block that waits on the fetch port, the port shows the corrected range in that same cycle, because the entry itself is only rewritten at the end of the cycle. This is the one case in which the fetch port changes under a waiting block without a flush of that block. The block keeps its place, and the flush of the redirect starts at the next index.

Entry correction
~~~~~~~~~~~~~~~~

In the redirect cycle the entry's prediction becomes the corrected one:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``end_off``, ``straddle``
     - *O* and no straddle for a 2-byte instruction. *O* + 1 for a 4-byte one, except at offset 15 where ``end_off`` is 15 and ``straddle`` is set only when the instruction is a CFI (kind other than ``CFI_NONE``). 15 and no straddle when predecode found no CFI.
   * - ``taken``, ``cfi_off``, ``cfi_kind``, ``cfi_rvc``
     - Taken, *O*, kind and size of the request.
   * - target, push
     - The redirect target and the corrected push.

The tail becomes *r* + 1, every younger entry is squashed and the spare flag is set. When the entry has committed any instruction and *O* is at or below its highest committed offset, the entry is marked complete at once, because its remaining instructions were squashed. Commit lanes of the same cycle are applied before this check. The entry then retires in order like any complete entry.

A backend request whose kind is not ``CFI_NONE`` is a *misprediction* when its taken bit differs from "the entry predicted a taken CFI at *O*", or when it is taken and its target differs from the stored target. A misprediction sets the entry's mispredicted bit and pulses the output for its kind: ``perf_mispredict_cond_o`` for ``CFI_COND``, ``perf_mispredict_ind_o`` for ``CFI_IND`` and ``CFI_ICALL``, and ``perf_mispredict_ret_o`` for ``CFI_RET``. A backend redirect that agrees with the stored prediction counts as a redirect but not as a misprediction.

Commit accumulation
-------------------

Each commit lane whose entry is valid updates it, lane 0 first:

* the highest committed offset becomes the lane's offset, and the entry records that it has commits;
* a load sets the entry's load bit;
* a lane with a kind other than ``CFI_NONE`` fills slot 0 when it is empty and slot 1 otherwise, with its offset, kind, size and taken bit, and stores its target for that slot (a third CFI replaces slot 1);
* a lane with ``last`` marks the entry complete.

Retire
------

The head retires when it is valid and complete, unless ``vflush_pending_i`` is set with ``vflush_pending_idx_i`` equal to the head. Whether the head is valid and complete is held in a flop, loaded at the end of the previous cycle from the next head, so a retire needs only the hold compare. At most one entry retires per cycle. ``retire_valid_o`` and ``retire_idx_o`` pulse in the retire cycle, and the metadata macros are read in that cycle. One cycle later ``upd_valid_o`` pulses with the record below, and ``ras_retire_valid_o`` pulses when the block's taken committed CFI is a call or a return.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``upd_record_o`` field
     - Value
   * - ``ftq_idx``, ``start_pc``
     - The retired entry.
   * - ``pred_slot``
     - Slot predictions stored at S3. A slot whose offset is above the entry's ``end_off`` is given as invalid, because a redirect cut the entry below it and its instruction belongs to a younger entry. The update engine therefore never judges such a slot stale.
   * - ``slot``, ``target``
     - Committed slots and their targets. The target of an empty slot is 0.
   * - ``mispredict``
     - The entry's mispredicted bit.
   * - ``btb_hit``, ``hints``
     - From the S3 write, 0 when it was killed.
   * - ``has_value_load``
     - A load of the block committed.
   * - ``meta_valid``, ``meta``
     - ``meta_valid`` is set when the S3 write was not killed. ``meta`` is the stored metadata then, and 0 otherwise, so ``sbp_upd`` skips every update that needs it.

``ras_retire_o`` takes the committed slot with ``taken`` set. A call (``CFI_CALL``, ``CFI_ICALL``) pushes its return address, which is the call's PC plus 2 or 4 by its size. A return (``CFI_RET``) pops.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 20 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - Clock and asynchronous active-low reset.
   * - ``ctrl_i``
     - in
     - ``pipe_ctrl_t``
     - Only ``s3_valid`` is used.
   * - ``alloc_valid_i``, ``alloc_i``, ``alloc_ready_o``
     - in, in, out
     - ``logic``, ``ftq_alloc_t``, ``logic``
     - S1 allocation.
   * - ``tail_o``, ``head_o``
     - out
     - ``ftq_idx_t``
     - Next index to allocate, oldest index.
   * - ``s3_valid_i``, ``s3_override_i``, ``s3_write_i``
     - in
     - ``logic``, ``logic``, ``ftq_s3_write_t``
     - S3 write and override.
   * - ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_block_o``
     - out, in, out
     - ``logic``, ``logic``, ``fetch_block_t``
     - Fetch port.
   * - ``fetch_flush_valid_o``, ``fetch_flush_idx_o``
     - out
     - ``logic``, ``ftq_idx_t``
     - Fetch flush.
   * - ``pd_valid_i``, ``pd_redirect_i``
     - in
     - ``logic``, ``pd_redirect_t``
     - Predecode correction.
   * - ``be_valid_i``, ``be_redirect_i``
     - in
     - ``logic``, ``be_redirect_t``
     - Backend redirect.
   * - ``ras_redirect_top_valid_i``, ``ras_redirect_top_i``
     - in
     - ``logic``, ``va_t``
     - Return-stack top for the restored checkpoint, valid when the restored stack holds an address.
   * - ``commit_i``
     - in
     - ``commit_lane_t [3:0]``
     - Commit lanes.
   * - ``vflush_pending_i``, ``vflush_pending_idx_i``
     - in
     - ``logic``, ``ftq_idx_t``
     - Entry held from retiring by a value flush request.
   * - ``redirect_valid_o``, ``redirect_o``
     - out
     - ``logic``, ``redirect_t``
     - Applied redirect.
   * - ``retire_valid_o``, ``retire_idx_o``
     - out
     - ``logic``, ``ftq_idx_t``
     - Retire.
   * - ``ras_retire_valid_o``, ``ras_retire_o``
     - out
     - ``logic``, ``ras_retire_t``
     - Committed return-stack push or pop.
   * - ``upd_valid_o``, ``upd_record_o``
     - out
     - ``logic``, ``upd_record_t``
     - Update record.
   * - ``perf_redirect_backend_o``, ``perf_redirect_predecode_o``, ``perf_redirect_ignored_o``
     - out
     - ``logic``
     - One-cycle pulses per applied or ignored request.
   * - ``perf_mispredict_cond_o``, ``perf_mispredict_ind_o``, ``perf_mispredict_ret_o``
     - out
     - ``logic``
     - One-cycle pulses per backend misprediction.

Reset
-----

Every status bit, pointer, the registered request and the retire outputs are reset. The allocation flop resets to 1 (an empty queue can allocate) and the head flop to 0. The entry fields are not reset, because an entry is written at allocation before it is read.

Assertions
----------

The RTL checks, with ``SBP_ASSERT_ON``: no allocation into a valid entry, no allocation without ``alloc_ready_o`` or in a redirect or override cycle, the bypass only at the tail, an override only with an S3 write, an S3 write only for a valid entry, retire of the valid head in order and exactly once (a retired entry is invalid in the next cycle unless it was reallocated), commit lanes only for valid entries, a stable fetch port while it waits (except for a redirect of the waiting block), every kept transfer equal to the entry it leaves behind, the allocation flop equal to the rule on the count and spare flag, the head flop equal to the head's valid and complete bits, the request's survival flag equal to the entry's valid bit after the cycle, a redirect applied only with that flag, and known values on the fetch port and the redirect.

Three progress bounds catch a queue that stops. You can expect an empty queue to allocate within 64 cycles, and a completed head held by a value flush request to be released within 2,048 cycles. A held index must also be valid, so a hold can never outlive its entry and later stop a reallocated one.

Verification
------------

``make test-unit_ftq`` builds ``dv/unit/ftq`` in ``build/ftq/unit_ftq`` twice, at the package depth and with ``Depth`` set to 6, and runs four seeds of 80,000 cycles each on both from random initial state, with assertions on. The testbench contains a reference model of this chapter's rules and compares every output of the unit with it in every cycle, stopping at the first cycle that differs. Around the unit it models the pipeline (S1 allocation, S2 and S3, random overrides), a fetch port with random ready, a core that commits the issued blocks in order on four lanes, backend redirects of every kind at uncommitted instructions, predecode corrections, requests for stale indexes, and value flush requests with replays. It covers:

* the full-queue case: a redirect to the youngest of 47 entries puts the corrected block on the fetch port at *t* + 2, and a second redirect to the youngest waits for a retire and allocates in the cycle after it;
* both value-replay orderings: the load committed in the middle of the block, and the load was the block's last instruction;
* a replay before the load commits;
* requests for stale indexes and for allocated blocks that have not yet been offered on the fetch port, which are ignored;
* a predecode correction on the port in the cycle in which S3 overrides the same block, a redirect of the block that waits on the fetch port, and 4-byte redirects at offset 15;
* a redirect in the same cycle as the retire of its entry, a redirect with commit lanes of its entry, a redirect of the entry in S3, and both request ports in one cycle;
* reset in mid-traffic twice per seed, with the outputs checked low during reset;
* the count of allocations against retires, squashes and live entries at the end.

The test fails when any of these cases is not reached.

Limitations
-----------

* The commit port can carry more CFIs in one block than the two record slots. A third CFI replaces slot 1, so the update record then loses a not-taken conditional.
* The predicted target of a not-taken committed slot is not kept. The record carries the target that the commit lane gave.
* The unit testbench model was written together with the RTL, from the rules in this chapter. The top-level reference model is the independent check.
