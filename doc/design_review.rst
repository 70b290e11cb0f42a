Design review
=============

The plan was reviewed before design by reviewers who had no part in it, and read a second time later against the requirements. The gating scheme that replaced the tagged-table mask (DR-17 to DR-21) was reviewed in the same way before its RTL was written, and so was a proposed second wide way in the value store (DR-22 to DR-26), which was rejected. Each row gives the failing case that was shown on the plan, its severity, the fix now in the design, and the test or run that covers it. A test name is a ``make test-<name>`` target, and ``make synth`` is the synthesis run. The status column says whether that test passes on the design as it stands (see the known issues in the README for every row that is not closed).

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 27 20 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A one-block loop commits one load a cycle, and each training is a read-modify-write of the single-port row that the lookup reads every cycle. The training queue fills and value training stalls.
     - high
     - A write-back buffer of hot value entries in flops merges trainings, forwards to lookups and writes back on eviction. A drop that still happens is counted and leaves an uncounted mark.
     - ``unit_vp`` (counter and dual scenarios: no drop allowed), ``top_value_two_per_cycle`` (``TRAIN_DROP`` read over APB after 10,000 cycles of two loads a cycle)
     - passes. A wide training that loses the wide way leaves the queue with the landing head (DR-23)
   * - DR-2
     - A lookup samples the last value while an older instance's training lands in the next cycle, so the count and the value come from two instants. A skipped or gated lookup is never counted.
     - high
     - Count and value are sampled in one cycle with landing trainings forwarded. A skipped or gated lookup leaves an uncounted mark that blocks releases for its set and tag.
     - ``unit_vp`` (landing and flush scenarios, gated lookups), model comparison of every released value in ``unit_vp``
     - passes
   * - DR-3
     - A committed instance enters the training queue while its FTQ-side record stays, so a younger lookup counts it twice and predicts one stride high.
     - high
     - Each instance has one owner: the record until commit, then the training queue until the training lands.
     - ``unit_vp`` (every scenario compares the count with its own model)
     - passes
   * - DR-4
     - A redirect inside a block keeps the entry, so a squashed load's identifier stays and every later instance predicts one stride high.
     - high
     - Record identifiers carry their offsets, and a redirect at (index, offset) clears the identifiers past the offset.
     - ``unit_vp`` (flush scenario: a redirect inside the load's own block and a replay in a block with two loads), ``top_value_stride``
     - passes
   * - DR-5
     - A linked return stack whose write pointer only advances overwrites a live return address after 31 leaf calls, and loses entries on recursion 32 deep plus one wrong-path call.
     - high
     - A 32-entry committed stack updated at retire plus a 48-entry speculative linked queue whose entries are freed only at retire or squash. Pointers are checkpointed per FTQ entry.
     - ``unit_ras`` (40 leaf calls, recursion 32 and 40 deep with wrong paths), ``top_ras_calls``, ``top_ras_recursion``, pointer assertions in ``sbp_ras``
     - passes
   * - DR-6
     - Value predictions and table state depend on the exact cycle an update lands, and a model fed with the design's write events hides a mutant that drops updates early.
     - high
     - The update engine's bank arbitration is specified cycle by cycle in the update engine document. The reference model computes it from the harness inputs alone and is compared with the design at every port in every cycle.
     - ``unit_upd``, every top-level test in lockstep with the reference model (see the reference model chapter)
     - fixed. Every top-level test that runs in lockstep finishes with no difference, and the comparison covers every update record, drop and discard
   * - DR-7
     - A replay redirect after the load commits cuts the block below its last instruction, so the block never retires, or the block retires first and the replay is ignored.
     - high
     - Each entry records its highest committed offset, and a redirect at or below it retires the entry at once. An entry with an outstanding flush request is held from retiring until the replay or an older redirect.
     - ``unit_ftq`` (both orderings), ``top_value_dr7`` (replays after a load committed in the middle of its block and after its last instruction)
     - passes
   * - DR-8
     - With 48 entries waiting, a redirect to the youngest entry frees nothing, so the corrected block waits for a retire.
     - medium
     - Normal allocation stops at 47 valid entries. A second redirect to the youngest before a retire waits for one, and the interface states this bound.
     - ``unit_ftq`` (full queue, both redirects), ``top_latency_full``
     - passes
   * - DR-9
     - Loop code with a conditional and a load in most blocks reads every tagged table, at least 67% of the ungated reads.
     - high
     - A presence filter in flops (the valid bit and one tag bit of every tagged way) skips a tagged table only when it cannot hit, and micro-BTB entries keep their kind hints for their whole life (see the power chapter). The earlier per-block mask raised conditional mispredictions by 1.50%.
     - ``top_power_reads``, ``top_power_mispredict`` (over the workload set, each figure printed per program)
     - fixed (0.330 of the ungated reads, mispredictions 0.07% higher)
   * - DR-10
     - A one-window loop leaves 0.05 free bank cycles for updates that need 1.9, so almost every record drops.
     - high
     - A write-back buffer of hot rows per table with forwarding to lookups, and updates that prediction-time metadata proves silent are skipped.
     - ``unit_upd`` (hot-bank stream and a row that lookups read every cycle), ``top_zero_bubble`` and ``top_power_mispredict`` (dropped updates per 1,000 blocks)
     - passes in the unit. At the top level a few drops remain when every buffered row of a lane is dirty on a bank that the loop reads every cycle (0.76 per 1,000 blocks on ``counter_loop`` in ``top_power_reads``).
   * - DR-11
     - The value arithmetic of the plan needs about 4.1 ns in one stage.
     - high
     - Counts for all four ways in S3, the fused multiply-add in S4, confidence and tracker insert in S5.
     - ``make synth`` (path classes ``value_s3``, ``value_s4``, ``value_s5``)
     - met before placement. The whole-design run on commit ``c53638f``, after the record's in-flight count became a tree, gives ``value_s3`` 586.5 ps, ``value_s4`` 1,577.2 ps and ``value_s5`` 878.6 ps of slack as synthesized
   * - DR-12
     - FTQ hot fields of about 7,100 bits and a tracker of 5,568 bits as flop arrays.
     - medium
     - Every flop array at or under 4,096 bits, split by field and access pattern. Read-once metadata goes to register-file macros.
     - ``make synth`` flop-array step (fails above 4,096 bits)
     - fixed. The whole-design runs of ``make synth`` on commits ``d35da27`` and ``c53638f`` find no flop array over 4,096 bits (the largest hold exactly 4,096)
   * - DR-13
     - A predicted load writes back a wrong value and the core commits a consumer of it in the next cycle, before the flush request, so a wrong result commits and the replay cuts below a committed offset.
     - high
     - The flush request comes exactly one cycle after the writeback, and the interface forbids the core to commit anything younger than a load whose value it used until that window has passed or the replay has arrived.
     - ``top_value_stride``, ``top_value_dr7`` (the harness core obeys the rule and the port model checks the request timing), assertion ``RedirectBelowCommit_A`` in the FTQ
     - fixed
   * - DR-14
     - A loop exit that only one tagged table predicts loses that table's mask bit on the first iteration that misses it, so gating mispredicts one exit in eight.
     - high
     - A mask bit is cleared only at the end of an epoch of 4,096 lookups in which its table never hit, and the update engine sets the bit of every table it allocates in for the block.
     - ``unit_pipe`` (``loop_exit``), ``top_gating_loop_exit``
     - fixed: the mask is gone, and the presence filter never skips a table that holds the tag (260 conditional mispredictions gated and ungated)
   * - DR-15
     - Predictions that rename never asks for (a third load renamed in one cycle, or a partial-tag alias at an offset that holds no load) stay in the tracker until it is full, and value prediction stops without an error.
     - high
     - When a block retires, every remaining tracker entry of that block is freed.
     - ``unit_vp`` (tracker scenario), ``top_value_tracker_full``
     - fixed
   * - DR-16
     - Code beyond 64 blocks misses the micro-BTB, and a miss read every table, so gating read about 94% of the ungated macros.
     - high
     - On a micro-BTB miss the chip enables come from a 1,024 x 4-bit array of window kind hints, reset to all ones and written from the BTB answer in S3.
     - ``unit_pipe`` (``many_windows``), ``top_gating_ubtb_overflow``, ``top_power_reads``
     - fixed. ``many_functions`` reads 0.26 of its ungated reads, and ``top_gating_ubtb_overflow`` has as many conditional mispredictions gated as ungated (316), since the FTQ leaves predicted slots past an entry's end out of its update record
   * - DR-17
     - A loop window and a straight-line window 32 KiB away share a window hint entry. Every S3 of the straight-line window writes 0, so the loop window, missing the micro-BTB, reads no direction table and predicts its conditional weakly not taken.
     - medium
     - Each window hint entry keeps a 4-bit tag of ``pc[18:15]`` and answers all ones on a mismatch. A BTB miss writes all ones.
     - ``unit_pipe`` (``hint_alias``)
     - fixed
   * - DR-18
     - The scheme called the block idle with no macro read while fetch stalls, but queued updates and the usefulness ageing sweep still read and write TAGE rows during a stall.
     - medium
     - Idle means no lookup read. Update and training accesses for pending work continue, keep their groups clocked and are not counted as lookup reads.
     - ``unit_pwr`` (1,000 stalled cycles), ``top_idle``, ``top_idle_forced``
     - fixed
   * - DR-19
     - The update engine and value predictor groups were kept clocked for a fixed 32 cycles after their last visible work, which their internal queues could outlast.
     - low
     - Both units export ``busy_o`` from their own state, and every group is clocked while it has work or had it in the cycle before. ``sbp_top`` asserts that a stopped group has no work.
     - ``unit_vp`` (busy drains after every scenario), ``unit_pwr``, the stop assertions in every top-level test
     - fixed
   * - DR-20
     - The filter is exact only if the update engine's install pulse comes in the cycle in which the buffered row changes. One cycle later, a lookup in S1 of that cycle skips a table whose buffered row it would hit in S2.
     - check
     - An assertion in ``sbp_pwr_filter`` checks that a skipped table has no matching buffered row in S2.
     - ``unit_pwr`` (filter testbench, which fails when the install rule is removed), every top-level test
     - fixed
   * - DR-21
     - The filter adds a set read and a compare after the index hash, in series with the macro chip enables on the S1 path.
     - check
     - No change. The S1 path class of the synthesis report includes the filter.
     - ``make synth`` (path class ``s1_index_hash``)
     - met before placement with little margin. The whole-design run on commit ``c53638f`` gives ``s1_index_hash`` 303.9 ps of slack as synthesized
   * - DR-22
     - A store of 512 sets with six narrow and two wide ways was proposed, so that both wide loads of one window are held. On a loop of 32 windows, each with a conditional and one load, whose write-back buffer evicts every set before its next training, gating reads BTB 1, bimodal 1, tagged 2, value lookup 6 and value fetch 6 macros, 16 in all, against 28 ungated. That is 57%.
     - high
     - Change rejected. The store keeps 1,024 sets of three narrow ways and one wide way, in three-macro rows.
     - ``top_power_reads``, with every read enable counted
     - passes. With every macro read enable counted, gated reads are 42.2% of ungated ones over the whole set
   * - DR-23
     - With six-macro rows the 12 value macros form two banks. A lookup in one bank leaves one bank for a row fetch and a write-back, so two wide loads a window over more than eight windows fill the training queue in 16 cycles and lose drop marks.
     - high
     - Change rejected. Four banks are kept, and a wide training that loses the wide way allocates nothing and leaves the queue with the landing head.
     - ``top_value_two_per_cycle``
     - passes. ``TRAIN_DROP`` reads 0 at two committed loads a cycle, counted from the end of the reset sweep
   * - DR-24
     - An eight-way match, a two-of-eight pick and an offset mux would sit in front of the in-flight count, which already failed timing in S3.
     - high
     - Change rejected.
     - ``make synth``, class ``value_s3``
     - met before placement. ``make synth`` on commit ``c53638f`` gives ``value_s3`` 586.5 ps of slack
   * - DR-25
     - Two narrow entries of one set both turn wide in one cycle. Landing both would put two loads in the single wide way and lose an entry without counting a drop.
     - medium
     - A training that takes a way lands alone as the head. The later of the two is judged on the row that the earlier one left, finds ``keep`` at 3 and loses the wide way, so its narrow way is invalidated and exactly one entry ends in the wide way.
     - ``top_value_wide_pair``, ``unit_vp`` (``twowide`` scenario)
     - passes
   * - DR-26
     - Pointer-heavy code commits two wide loads a cycle, drops trainings and runs out of its four drop marks. Each lost mark started a 256-cycle sweep that emptied the whole value table, so releases stopped again and again.
     - high
     - A lost mark holds releases for its set only, from a flop per set, until a training of that set accepted after the loss lands. No sweep is started. The residual risk, one wrong stride value caught by validation after the hold ends, is stated in the value predictor chapter.
     - ``unit_vp`` (``overflow`` and ``holdpipe`` scenarios), ``top_value_mark_burst``
     - passes
