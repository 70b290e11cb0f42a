Prediction pipeline
===================

``sbp_pipe`` runs the three prediction stages and selects the next fetch-block PC. S1 holds the PC of the block being predicted and takes the micro-BTB answer in the same cycle. S2 is the cycle in which the table macros are read. S3 combines the BTB, TAGE, ITTAGE and return-stack answers into the final prediction, writes it to the FTQ and overrides S1 when it differs. The unit also tracks which FTQ entries are in the value stages S4 and S5 and drives the stage control ``ctrl_o`` that every other unit follows.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work in ``sbp_pipe``
   * - S1
     - PC register, micro-BTB answer, next-PC select, FTQ allocation, table read enables, history push.
   * - S2
     - Carries the block (FTQ index, start PC, S1 prediction, micro-BTB hit and entry, read enables). S2 never stalls.
   * - S3
     - Final prediction, comparison with the S1 prediction, override, FTQ write, return-stack push or pop, micro-BTB training, value-stage block. S3 never stalls.
   * - S4, S5
     - Valid bit and FTQ index of the blocks in the value stages.

S1 holds a block in every cycle out of reset. The S1 block *fires* when ``ftq_alloc_ready_i`` is set and S1 is not killed in that cycle. A block that fires is allocated in the FTQ at index ``ftq_tail_i`` and moves to S2. S2 and S3 move on in every cycle, so ``ctrl_o.s2_fire`` equals ``s2_valid`` and ``ctrl_o.s3_fire`` equals ``s3_valid``.

Next PC
-------

The next S1 PC is chosen in this order:

#. A redirect (``redirect_valid_i``) loads ``redirect_i.target``, whatever its source and kind. For a predecode correction of a return the FTQ has already put the restored return-stack top into that field.
#. An S3 override loads the next PC of the final prediction.
#. A block that fires loads the next PC of its S1 prediction (``ubtb_rsp_i.pred.target``).
#. Otherwise S1 holds its PC.

The ``target`` field of a ``block_pred_t`` is always the next fetch PC. For a block that is not taken it is the next window, or the next window plus 2 when the block straddles.

The first block after reset starts at ``boot_addr_i``. The unit uses ``boot_addr_i`` as the S1 PC until the first clock edge after reset, so the boot block can fire in the first cycle after reset.

After a redirect presented to the FTQ in cycle *t*, ``redirect_valid_i`` is set in *t+1* and the corrected PC is in S1 in *t+2*, where it can fire and be passed to the fetch port in the same cycle.

S1 allocation and lookup
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value in S1
   * - ``lookup_o.valid``, ``ftq_alloc_valid_o``, ``hist_s1_push_valid_o``, ``perf_lookup_o``
     - The S1 block fires.
   * - ``lookup_o.pc``, ``ftq_alloc_o.start_pc``
     - The S1 PC.
   * - ``lookup_o.ftq_idx``, ``ctrl_o.s1_idx``
     - ``ftq_tail_i``.
   * - ``ftq_alloc_o.pred``
     - The micro-BTB answer (``ubtb_rsp_i.pred``), or its next-window fallback.
   * - ``ftq_alloc_o.hist``
     - ``hist_ckpt_i``, the history positions before the block's push.
   * - ``hist_s1_push_o``, ``hist_s1_target_o``
     - Push, taken flag and next PC of the S1 prediction.
   * - ``s1_next_pc_o``
     - The S1 PC of the next cycle: the redirect target, the override target, the S1 prediction's next PC when the block fires, else the S1 PC. The value predictor registers its set from it, so its macro controls start at flops.

Read gating
~~~~~~~~~~~

``lookup_o.en`` selects the macros that the block reads. A table reads only when ``lookup_o.valid`` is set, so a held S1 block reads nothing. When ``cfg_i.gate_en`` is set, the enables follow the kind hints of the micro-BTB answer and ``tage_present_i``, the presence filter's answer for the same lookup. When ``gate_en`` is clear, every enabled table is read. The power chapter gives the table of enables, the hint rules and the filter.

A lookup with every table enabled reads 18 macros: one BTB bank, two target-table banks, one bimodal bank, eight tagged tables, three ITTAGE tables and three value macros. A gated lookup reads the BTB bank, a bimodal bank for a conditional block, the tagged tables that can hit, and the target, ITTAGE and value macros that its kinds need.

A value lookup that is not read leaves the value predictor's uncounted mark for the block, because ``sbp_vp`` takes ``lookup_o.en.vp`` as the sign that the block did not look up.

Final prediction
----------------

In S3 the unit takes the BTB answer (``btb_rsp_i``) for the block's window and the block's own S1 prediction. Each BTB slot is resolved as follows.

* A slot is *in the block* when it is valid and its offset is at or after the offset of the block's start PC.
* The direction of a conditional slot is ``tage_rsp_i.taken`` for that slot. Every other kind is taken.
* The target is ``itt_rsp_i.target`` for an indirect jump or call when ITTAGE hits, ``ras_top_i`` for a return when ``ras_top_valid_i`` is set, and ``btb_rsp_i.target`` otherwise. The target is known when it came from ITTAGE or the return stack, or when ``btb_rsp_i.target_valid`` is set.
* A slot is *predicted taken* when it is in the block, its direction is taken and its target is known. A CFI without a known target is predicted to fall through.

A window can hold more CFIs than the BTB has slots. The taken CFI of the S1 prediction is therefore a third candidate, the *micro-BTB candidate*, when all of these hold:

* The block hit in the micro-BTB and its S1 prediction is taken.
* No valid BTB slot has the same offset, whatever its kind. When a slot sits there, the BTB and TAGE answer for that CFI.
* It is not a conditional branch with two conditional slots of the block before it, because the block would then push three bits.

The micro-BTB candidate is always predicted taken and keeps its offset, kind and size from the S1 prediction. Its target is ``itt_rsp_i.target`` for an indirect kind when ITTAGE hits, ``ras_top_i`` for a return when ``ras_top_valid_i`` is set, and the S1 target otherwise.

The first candidate predicted taken in offset order ends the block. When nothing is taken, the final prediction is the next window, not taken, and a BTB miss gives no push. The S3 prediction thus never drops a CFI that the micro-BTB learned and the BTB does not hold, and it still overrides when a BTB slot at the same offset or an earlier taken slot disagrees.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Block ends at candidate *s*
     - Nothing taken
   * - ``taken``
     - 1
     - 0
   * - ``cfi_off``, ``cfi_kind``, ``cfi_rvc``
     - From candidate *s*
     - 0, ``CFI_NONE``, 0
   * - ``end_off``
     - CFI offset, plus 1 for a 4-byte CFI below offset 15
     - 15
   * - ``straddle``
     - Candidate *s* is a 4-byte CFI at offset 15
     - A slot in the block is a 4-byte CFI at offset 15
   * - ``target``
     - Target of candidate *s*
     - Next window, plus 2 when straddling

The push holds one bit for each conditional candidate in the block up to and including the ending one, in offset order. The bit is 1 for the ending candidate and 0 for the others, so a block pushes 0, 1 or 2 bits. ``bits[0]`` is the first conditional candidate, and bits beyond ``count`` are 0.

The slot predictions written to the FTQ (``ftq_s3_write_o.slot``) mark as valid every slot in the block up to and including the ending candidate, and set ``taken`` only for an ending slot. A block that ends at the micro-BTB candidate has no taken slot, and the FTQ finds its CFI in ``pred``.

Assertions check the shape of every S1 block that fires and of every S3 block: ``end_off`` is at or after the start offset, and a taken CFI lies between the start offset and ``end_off``.

Override
~~~~~~~~

The final prediction is compared with the S1 prediction that the block carried. The block overrides when any of these differ: ``end_off``, ``straddle``, ``taken``, ``target``, or the push (``count`` and the bits below it). A redirect in the same cycle wins, and then nothing is overridden.

On an override in cycle *t*:

* ``ftq_s3_override_o``, ``hist_override_o`` and ``perf_override_o`` are set, with the final push and next PC on ``hist_override_push_o`` and ``hist_override_target_o``.
* S1 and S2 are killed (``kill_s1``, ``kill_s2``). The S3 block stays and is written to the FTQ.
* S1 holds the final next PC in *t+1*.

S3 is then empty in *t+1* and *t+2*, so an override costs exactly two bubbles.

S3 outputs
~~~~~~~~~~

A block in S3 *goes* when S3 is valid and not killed by a redirect. These outputs are qualified by it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``ftq_s3_valid_o``, ``ftq_s3_write_o``
     - Final prediction, slot predictions, BTB hints (0 on a miss), BTB hit, ``ras_ckpt_i`` and the BTB, TAGE and ITTAGE metadata, for every block that goes.
   * - ``ras_s3_push_o``, ``ras_s3_push_addr_o``
     - The block ends with a taken call. The address is the call's PC plus 2 or 4 by its size.
   * - ``ras_s3_pop_o``
     - The block ends with a taken return.
   * - ``ubtb_train_o``
     - ``valid`` when the BTB hit or the micro-BTB hit in S1. Carries the start PC, the final prediction and the BTB hints. On a BTB miss the hints are 0 when the block hit the micro-BTB in S1 and all ones when it missed. ``hint_valid`` is set for every block that goes and read the BTB (``btb_rsp_i.read``), so the window hints are written even when ``valid`` is clear.
   * - ``vp_s3_block_o``
     - FTQ index, start PC, final ``end_off`` and ``taken`` of the block.

Redirects and kills
-------------------

A predecode redirect (``src`` is ``SRC_PREDECODE``) sets ``ubtb_train_o.drop`` in the redirect cycle with ``start_pc`` set to ``redirect_i.start_pc``, and the micro-BTB invalidates the entry of that block. This is needed because S3 keeps the micro-BTB candidate, so a stale or aliased micro-BTB CFI that the BTB does not hold would otherwise be fetched again and again.

A redirect kills every block in S1, S2 and S3. Blocks in S4 and S5 are killed only when they are strictly younger than the redirected entry. The age is measured from the redirected index towards ``ftq_tail_i``: a block at index *i* is younger when *i* differs from the redirected index *r* and (*i* − *r*) mod 48 is less than (``ftq_tail_i`` − *r*) mod 48, where a tail distance of 0 means the queue is full and every other index is younger.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Kill
     - Asserted on
   * - ``kill_s1``, ``kill_s2``
     - Redirect or override.
   * - ``kill_s3``
     - Redirect.
   * - ``kill_s4``, ``kill_s5``
     - Redirect, with a valid block in that stage that is younger than the redirected entry.

Fetch rate
~~~~~~~~~~

On ``ubtb_loop`` the fetch rate was 0.891 committed blocks per unstalled cycle with read gating and 0.887 without (``make test-top_power_reads``, seed 26, on commit ``dace3a9``). The 0.95 limit is checked by ``make test-top_zero_bubble``.

Stall and clock gating
----------------------

When the FTQ is full (``ftq_alloc_ready_i`` clear) and nothing kills S1, the S1 block holds, no macro is read and ``stall_o`` is set. S2 and S3 drain. ``sbp_pipe`` is clocked by the ``PIPE`` clock group, which stops while S1 is stalled and S2 to S5 are empty and no redirect or retire arrives (see the power chapter). The S1 PC register and the stage payload registers are also enable flops that load only when their stage takes a new block.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset.
   * - ``boot_addr_i``
     - in
     - ``va_t``
     - First PC after reset.
   * - ``ready_i``
     - in
     - ``logic``
     - The reset synchronizer's copy of its last stage. S1 holds a block only while it is set.
   * - ``cfg_i``
     - in
     - ``cfg_t``
     - Component enables and ``gate_en``.
   * - ``ubtb_rsp_i``
     - in
     - ``ubtb_rsp_t``
     - S1 micro-BTB answer.
   * - ``tage_present_i``
     - in
     - ``logic [7:0]``
     - Tagged tables that the presence filter allows for the S1 lookup.
   * - ``btb_rsp_i``, ``btb_meta_i``
     - in
     - ``btb_rsp_t``, ``btb_meta_t``
     - S3 BTB answer and metadata.
   * - ``tage_rsp_i``, ``tage_meta_i``
     - in
     - ``tage_rsp_t``, ``tage_meta_t``
     - S3 directions and metadata.
   * - ``itt_rsp_i``, ``itt_meta_i``
     - in
     - ``itt_rsp_t``, ``itt_meta_t``
     - S3 indirect target and metadata.
   * - ``ras_top_valid_i``, ``ras_top_i``
     - in
     - ``logic``, ``va_t``
     - Return-stack top in S3.
   * - ``ras_ckpt_i``
     - in
     - ``ras_ckpt_t``
     - Return-stack pointers for the S3 write.
   * - ``hist_ckpt_i``
     - in
     - ``hist_ckpt_t``
     - History positions for the S1 allocation.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - ``logic``, ``redirect_t``
     - Redirect from the FTQ.
   * - ``ftq_alloc_ready_i``, ``ftq_tail_i``
     - in
     - ``logic``, ``ftq_idx_t``
     - FTQ can allocate, and the index it will allocate. Both are flop outputs of the FTQ, so the S1 fire waits only on the kills.
   * - ``lookup_o``
     - out
     - ``lookup_req_t``
     - S1 lookup to every table.
   * - ``s1_next_pc_o``
     - out
     - ``va_t``
     - S1 PC of the next cycle, the output of the next-PC select.
   * - ``ctrl_o``
     - out
     - ``pipe_ctrl_t``
     - Stage valids, indexes and kills.
   * - ``ftq_alloc_valid_o``, ``ftq_alloc_o``
     - out
     - ``logic``, ``ftq_alloc_t``
     - S1 allocation.
   * - ``ftq_s3_valid_o``, ``ftq_s3_override_o``, ``ftq_s3_write_o``
     - out
     - ``logic``, ``logic``, ``ftq_s3_write_t``
     - S3 write and override.
   * - ``ubtb_train_o``
     - out
     - ``ubtb_train_t``
     - Micro-BTB training.
   * - ``hist_s1_push_valid_o``, ``hist_s1_push_o``, ``hist_s1_target_o``
     - out
     - ``logic``, ``hist_push_t``, ``path_push_t``
     - S1 history push.
   * - ``hist_override_o``, ``hist_override_push_o``, ``hist_override_target_o``
     - out
     - ``logic``, ``hist_push_t``, ``path_push_t``
     - History rebuild on an override.
   * - ``ras_s3_push_o``, ``ras_s3_pop_o``, ``ras_s3_push_addr_o``
     - out
     - ``logic``, ``logic``, ``va_t``
     - Return-stack operation of the S3 block.
   * - ``vp_s3_block_o``
     - out
     - ``vp_stage_t``
     - Block range for the value stages.
   * - ``stall_o``
     - out
     - ``logic``
     - S1 holds because the FTQ is full.
   * - ``perf_lookup_o``, ``perf_override_o``
     - out
     - ``logic``
     - One-cycle pulses per lookup and per override.

Assertions
----------

The unit asserts that it allocates only when the FTQ is ready, that an override has a block in S3 and is followed by two empty S3 cycles, that a redirect puts its target in S1 in the next cycle, that a stall keeps the S1 PC, that ``s1_next_pc_o`` is the S1 PC of the next cycle, that no push count is 3, and that the lookup valid and stage control are known.

Verification status
-------------------

``make test-unit_pipe`` runs ``sbp_pipe`` and ``sbp_ubtb`` together (seeds 1 and 2) against a testbench that plays the BTB, TAGE and FTQ from a small program model. In every cycle it checks the stage valids, allocation, stall, the S4 and S5 valids, indexes and kills against the order in which the testbench allocated the blocks, the read enables against the gating table of the power chapter, the window hints of every micro-BTB miss, the override rule and its two bubbles, that a redirect or override target is in S1 one cycle later, and that the S1 PC is the ``s1_next_pc_o`` of the cycle before. The tests are listed below with the figures of the last run.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Case
     - Result
   * - ``zero_bubble``
     - Two-block taken loop held in the micro-BTB
     - 1.000 blocks a cycle (limit 0.95), no override in steady state
   * - ``alias``
     - Two blocks whose start PCs would share a tag if the start offset were folded (0x2008 and 0x12018)
     - 1.000 blocks a cycle, no override, no micro-BTB answer with a CFI before its start offset
   * - ``three_cfi``
     - One window with a not-taken conditional, a jump and a taken conditional, as two blocks. The BTB first holds the last two CFIs, then the first two
     - 1.000 blocks a cycle (limit 0.95) and no override after the BTB loses the last branch
   * - ``stall_redirect``
     - FTQ ready 70% of cycles, injected backend and predecode redirects (including a predecode return) to the block in S3
     - Every check holds, redirects meet overrides in the same cycle, and the first lookup of a block after its predecode redirect misses in the micro-BTB
   * - ``value_kills``
     - FTQ ready 90% of cycles, redirects to the entries in S2 to S5, to older live entries and to the entry at ``ftq_tail_i`` (a full queue)
     - Every S4 and S5 block younger than the redirected entry is killed and every older one is kept. At least 100 of each and one redirect to the tail entry are required (635, 604 and 35 with seed 1)
   * - ``loop_exit``
     - Loop taken seven times of eight, exit known only to table 4, gating on and off. The testbench answers present for tables 1 and 4 and for each other table at random (12%)
     - Every exit reads table 4 and no exit is mispredicted, gated or ungated
   * - ``hint_keep``
     - The BTB misses the loop block for 40 cycles while the micro-BTB holds it
     - No micro-BTB hit of the block skips its direction tables during or after the outage
   * - ``cfi_size``
     - A compressed jump held in the micro-BTB, and a compressed jump that only the micro-BTB holds (S3 keeps it as the micro-BTB candidate)
     - The size bit of every taken S1 and S3 prediction equals the program's
   * - ``hint_alias``
     - A loop window with a conditional and a straight-line window 32 KiB away that the BTB misses, in code larger than the micro-BTB
     - No micro-BTB miss of the loop window skips its direction tables
   * - ``many_windows``
     - 256 windows (conditional, load, empty, and a jump back), too many for the micro-BTB
     - Every miss in a window seen at S3 reads only the tables its kinds need, and every table when the BTB holds no entry for the window (0.330 of the ungated reads with seeds 1 and 2)
   * - ``sweep_hints``
     - The program of ``many_windows`` with four BTB sweeps of 256 cycles, in which every S3 answer is a miss with ``btb_rsp_i.read`` clear
     - No block answered during a sweep writes its window hints, so every later micro-BTB miss reads with the hints written before the sweep. At least one swept block with a micro-BTB hit and one with a miss, and 100 later misses of swept windows, are required (160, 726 and 638 with seed 1)

This testbench has no model of the micro-BTB contents and replacement, so here the S1 answer on a hit is checked only through the override rule. ``make test-unit_ubtb`` checks the micro-BTB alone against a model of its chapter. It sends a redirect only for an entry that is still live in its own model of the FTQ, as the FTQ does.
