Design review
=============

The plan was reviewed before design by reviewers who had no part in it, and read a second time later against the requirements. The gating scheme that replaced the tagged-table mask (DR-17 to DR-21) was reviewed in the same way before its RTL was written, and so was a proposed second wide way in the value store (DR-22 to DR-26), which was rejected. The confident-first pick and the folded pattern table index of the value predictor (DR-27 to DR-31) were reviewed against the value predictor chapter while their RTL was written. Each row gives the failing case that was shown on the plan, its severity, the fix in the design as it stands, what covers the case, and a status that gives the decision first and the cover second.

Tests are named as ``make list-tests`` prints them, and you run one with ``make test-<name>``. Proofs are named as ``make formal`` prints them, and you run one with ``make formal-<name>``. Every named test runs in CI in ``make test``, and every named proof in ``make formal``. ``make synth`` is the whole-design synthesis, which runs outside CI. A test is named only when it checks the case, and a test that merely runs through the case is said to do so.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Status
     - Meaning
   * - Fixed
     - The design carries the fix of the row.
   * - Rejected
     - The proposed change was not made, and the design was kept.
   * - No change
     - The design already handles the case, and the row names the run that shows it.
   * - Accepted
     - The case remains in the design, for the reason that the Fix column gives.
   * - Accepted and listed
     - As Accepted, and the cost is also stated in the value predictor chapter and listed under the README's known issues.
   * - Passes in CI
     - Every named test and proof checks the case, and each passed.
   * - Partly covered
     - Part of the case is checked and passes. The row names the part that no test checks.
   * - Met by ``make synth``
     - The synthesis run meets the figure. It is outside CI, so a regression is found only when you run it again.
   * - No covering test
     - No test or proof checks the case.

The statuses come from the CI run of commit ``c37a941`` (``bash .ci/run``), which ended with ``249 passed, 0 failed`` with no test listed in ``dv/known_failures.txt``. The figures of the workload set quoted in the rows (reads, mispredictions and dropped updates) come from the same CI run, as printed by ``make test-top_power_reads`` and ``make test-top_power_mispredict``. The other figures come from the chapters that the rows name. Rows that name ``make synth`` give the slacks of the run on ``98f00b6`` after the floorplan repair, with a worst setup slack of 329.6 ps and no class under 300 ps (see :doc:`synthesis`). ``make synth`` on ``2ab6da4``, which has the stale bits of DR-33, and on ``1fd6bc2``, which has the read flag of DR-34, also pass, each with a worst setup slack of 381.6 ps and no class under 300 ps.

.. list-table::
   :header-rows: 1
   :widths: 5 22 6 21 24 22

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
     - ``unit_vp`` (``counter`` scenario at one load a cycle and ``dual`` at two, which fail on any dropped training), ``top_value_two_per_cycle`` (``TRAIN_DROP`` must read 0 over at least 10,000 cycles at 1.9 committed loads a cycle or more)
     - Fixed. Passes in CI.
   * - DR-2
     - A lookup samples the last value while an older instance's training lands in the next cycle, so the count and the value come from two instants. A skipped or gated lookup is never counted.
     - high
     - Count and value are sampled in one cycle with landing trainings forwarded. A skipped or gated lookup leaves an uncounted mark that blocks releases for its set and tag.
     - ``unit_vp`` (``landing`` scenario with trainings landing while lookups sample, ``flush`` scenario with 4% of lookups gated, and in every scenario a wrong release of a constant-stride load fails), ``top_value_inflight`` (no used value may be wrong)
     - Fixed. Passes in CI.
   * - DR-3
     - A committed instance enters the training queue while its FTQ-side record stays, so a younger lookup counts it twice and predicts one stride high.
     - high
     - Each instance has one owner: the record until commit, then the training queue until the training lands.
     - ``unit_vp`` (``counter`` and ``dual`` at one block a cycle, where a double count releases a value one stride high and fails the run), ``top_value_inflight``
     - Fixed. Passes in CI.
   * - DR-4
     - A redirect inside a block keeps the entry, so a squashed load's identifier stays and every later instance predicts one stride high.
     - high
     - Record identifiers carry their offsets, and a redirect at (index, offset) clears the identifiers past the offset.
     - ``unit_vp`` (``flush`` scenario, which needs a redirect inside the load's own block and a replay in a block with two loads), ``top_value_inflight`` (redirects at 5% of blocks, one block in five resolved in the cycle after its transfer), ``top_value_stride``
     - Fixed. Passes in CI. ``top_value_stride`` checks no value itself, so only its lockstep comparison with the reference model covers the case.
   * - DR-5
     - A linked return stack whose write pointer only advances overwrites a live return address after 31 leaf calls, and loses entries on recursion 32 deep plus one wrong-path call.
     - high
     - A 32-entry committed stack updated at retire plus a 48-entry speculative linked queue whose entries are freed only at retire or squash. Pointers are checkpointed per FTQ entry.
     - ``unit_ras`` (40 leaf calls, recursion 32 and 40 deep with wrong paths, every return checked), ``top_ras_calls`` (no return mispredicted more than twice at one address), ``top_ras_edges`` (a return that the 32-level stack holds is never mispredicted, with at least 100 pushes onto a full stack), ``top_ras_recursion`` (checked by the return-stack assertions of ``sbp_top_sva``), pointer assertions in ``sbp_ras``
     - Fixed. Passes in CI.
   * - DR-6
     - Value predictions and table state depend on the exact cycle an update lands, and a model fed with the design's write events hides a mutant that drops updates early.
     - high
     - The update engine's bank arbitration is specified cycle by cycle in the update engine document. The reference model computes it from the harness inputs alone and is compared with the design at every port in every cycle.
     - ``unit_upd`` (tables compared with its own model after every phase), every top-level test that runs in lockstep with the reference model, ``harness_selftest`` (the comparison must report a changed update record)
     - Fixed. Passes in CI. The comparison covers every update record and every counter read, ``UPDATE_DROP`` included. Bank grants and buffer rows are not compared, so a wrong write shows only through a later prediction or counter (see :doc:`reference_model`). ``top_value_accuracy`` and ``top_power_mispredict`` never run in lockstep, and ``top_power_reads_ref`` covers the first 40,000 instructions of each trace.
   * - DR-7
     - A replay redirect after the load commits cuts the block below its last instruction, so the block never retires, or the block retires first and the replay is ignored.
     - high
     - Each entry records its highest committed offset, and a redirect at or below it retires the entry at once. An entry with an outstanding flush request is held from retiring until the replay or an older redirect.
     - ``unit_ftq`` (replays after a mid-block commit and after the last commit, both required, outputs compared with its own model), ``top_value_dr7`` (both replays, redirects past a pending replay, and the cycle watchdog fails a block that never retires)
     - Fixed. Passes in CI.
   * - DR-8
     - With 48 entries waiting, a redirect to the youngest entry frees nothing, so the corrected block waits for a retire.
     - medium
     - Normal allocation stops at 47 valid entries. A second redirect to the youngest before a retire waits for one, and the interface states this bound.
     - ``unit_ftq`` (full queue, both redirects to the youngest), ``top_latency_full`` (the port model holds the second redirect to two cycles after the commit that completes the oldest block)
     - Fixed. Passes in CI.
   * - DR-9
     - Loop code with a conditional and a load in most blocks reads every tagged table, at least 67% of the ungated reads.
     - high
     - A presence filter in flops (the valid bit and one tag bit of every tagged way) skips a tagged table only when it cannot hit, and micro-BTB entries keep their kind hints for their whole life (see the power chapter). The earlier per-block mask raised conditional mispredictions by 1.50%.
     - ``top_power_reads`` (gated reads at most 50% of ungated over the workload set), ``top_power_mispredict`` (a rise of at most 1% over the set)
     - Fixed. Passes in CI for the whole set, which reads 41.2% of its ungated reads with a rise of −0.23%. Per-program figures are reported, not checked. They range from 31.2% to 51.8%, so some programs read more than half.
   * - DR-10
     - A one-window loop leaves 0.05 free bank cycles for updates that need 1.9, so almost every record drops.
     - high
     - A write-back buffer of hot rows per table with forwarding to lookups, and updates that prediction-time metadata proves silent are skipped.
     - ``unit_upd`` (``hot`` phase, one window at 95% bank load, and ``hotrow`` phase, lookups on the record's rows every cycle, both failing on any drop), ``top_new_branch`` (a one-window loop at one block a cycle, whose new branch must never be mispredicted from 64 instances after its first taken one)
     - Fixed. Partly covered. The named tests pass. At the top level no test checks ``UPDATE_DROP``. ``top_new_branch`` prints its drops, and ``top_power_reads`` reports 0.09 per 1,000 blocks over the set, gated and ungated runs together.
   * - DR-11
     - The value arithmetic of the plan needs about 4.1 ns in one stage.
     - high
     - Counts for all four ways in S3, the fused multiply-add in S4, confidence and tracker insert in S5.
     - ``make synth`` (path classes ``value_s3``, ``value_s4`` and ``value_s5``)
     - Fixed. Met by ``make synth`` on ``98f00b6``, with 520.8 ps, 1,617.2 ps and 1,986.2 ps of slack.
   * - DR-12
     - FTQ hot fields of about 7,100 bits and a tracker of 5,568 bits as flop arrays.
     - medium
     - Every flop array at or under 4,096 bits, split by field and access pattern. Read-once metadata goes to register-file macros.
     - ``make synth`` (flop-array check, which fails the run above 4,096 bits)
     - Fixed. Met by ``make synth`` on ``98f00b6``. None of its 362 arrays and memories is over 4,096 bits, and the largest holds exactly 4,096.
   * - DR-13
     - A predicted load writes back a wrong value and the core commits a consumer of it in the next cycle, before the flush request, so a wrong result commits and the replay cuts below a committed offset.
     - high
     - The flush request comes exactly one cycle after the writeback, and the interface forbids the core to commit anything younger than a load whose value it used until that window has passed or the replay has arrived.
     - ``top_value_stride``, ``top_value_dr7`` (the port model checks the request timing), proof ``vpv`` (the request is raised exactly when a mismatch of the cycle before survives), assertion ``RedirectBelowCommit_A`` of ``sbp_ftq`` in every top-level test
     - Fixed. Passes in CI. The commit rule binds the core, and the harness core obeys it, so no test commits early.
   * - DR-14
     - A loop exit that only one tagged table predicts loses that table's mask bit on the first iteration that misses it, so gating mispredicts one exit in eight.
     - high
     - The mask was removed. The presence filter of DR-9 never skips a table that holds the block's tag.
     - ``unit_pipe`` (``loop_exit``, in which every exit must read table 4, the only table that predicts it, and no exit may be mispredicted, gated or ungated), ``top_gating_loop_exit`` (gated mispredictions at most 1% above ungated with the whole design)
     - Fixed. Passes in CI. The unit testbench drives the filter's answers from its own model, and ``unit_pwr`` checks the filter itself (DR-20).
   * - DR-15
     - Predictions that rename never asks for (a third load renamed in one cycle, or a partial-tag alias at an offset that holds no load) stay in the tracker until it is full, and value prediction stops without an error.
     - high
     - When a block retires, every remaining tracker entry of that block is freed.
     - ``unit_vp`` (``wideswap`` scenario, whose tracker model frees at retire), ``top_value_wide_swap`` and ``top_random_1`` (the tracker checker's ``TrackerHoldsLive_A``), proof ``vpv`` (every prediction leaves by its retired entry at the latest)
     - Fixed. Passes in CI. The tests were judged on a copy of the RTL whose tracker frees nothing at retire, a deliberate test bug that is not in the design. The ``wideswap`` scenario failed on its rename tags and the two top-level tests stopped on ``TrackerHoldsLive_A``. The ``tracker`` scenario of ``unit_vp`` and ``top_value_tracker_full``, named here before, passed on that copy and do not cover the case.
   * - DR-16
     - Code beyond 64 blocks misses the micro-BTB, and a miss read every table, so gating read about 94% of the ungated macros.
     - high
     - On a micro-BTB miss the chip enables come from a 1,024 x 4-bit array of window kind hints, reset to all ones and written from the BTB answer in S3.
     - ``unit_pipe`` (``many_windows``, in which every miss must read exactly the tables of its window), ``top_gating_ubtb_overflow`` (mispredictions gated at most 1% above ungated on 160 blocks), ``top_power_reads``
     - Fixed. Passes in CI. ``top_gating_ubtb_overflow`` has 316 conditional mispredictions gated and 316 ungated (see the power chapter, Stale window hints). The read ratios of the two tests are reported but not checked.
   * - DR-17
     - A loop window and a straight-line window 32 KiB away share a window hint entry. Every S3 of the straight-line window writes 0, so the loop window, missing the micro-BTB, reads no direction table and predicts its conditional weakly not taken.
     - medium
     - Each window hint entry keeps a 4-bit tag of ``pc[18:15]`` and answers all ones on a mismatch. A BTB miss writes all ones.
     - ``unit_pipe`` (``hint_alias``, in which no micro-BTB miss of the loop window may skip its direction tables)
     - Fixed. Passes in CI. No top-level test places two windows 32 KiB apart.
   * - DR-18
     - The scheme called the block idle with no macro read while fetch stalls, but queued updates and the usefulness ageing sweep still read and write TAGE rows during a stall.
     - medium
     - Idle means no lookup read. Update and training accesses for pending work continue, keep their groups clocked and are not counted as lookup reads.
     - ``unit_pwr`` (clock enables compared with its model in every cycle, 1,000 quiet stalled cycles, update and value groups clocked while busy), ``top_idle`` and ``top_idle_forced`` (a 1,000-cycle stall, checked once the pending work has drained), the stop assertions of ``sbp_top`` in every top-level test
     - Fixed. Passes in CI. Work that continues into a stall is checked by the stop assertions and the lockstep comparison, because ``top_idle`` measures only the quiet part.
   * - DR-19
     - The update engine and value predictor groups were kept clocked for a fixed 32 cycles after their last visible work, which their internal queues could outlast.
     - low
     - Both units export ``busy_o`` from their own state, and every group is clocked while it has work or had it in the cycle before. ``sbp_top`` asserts that a stopped group has no work.
     - ``unit_vp`` (``busy_o`` must fall after every scenario and stay low), ``unit_upd`` (the engine is clocked only by records, sweeps and ``busy_o``, and a bank request with the clock stopped fails), ``unit_pwr``, proof ``upd_drain``, ``PipeStoppedBusy_A`` to ``VpvStoppedBusy_A`` in every top-level test
     - Fixed. Passes in CI. ``busy_o`` covers every buffer row that reads, waits or writes back (``RowsNeedWork_A``, proved by ``upd_drain``), and the agemark phase of ``unit_upd`` ends an ageing pass with a marked row under a clock that follows ``busy_o`` alone. ``upd_drain`` proves the drain at a queue of 2 only, which the README lists as a known issue.
   * - DR-20
     - The filter is exact only if the update engine's install pulse comes in the cycle in which the buffered row changes. One cycle later, a lookup in S1 of that cycle skips a table whose buffered row it would hit in S2.
     - check
     - An assertion in ``sbp_pwr_filter`` (``SkippedTableHits_A``) checks that a skipped table has no matching buffered row in S2.
     - ``unit_pwr`` (filter testbench, whose model includes the install pulse), ``SkippedTableHits_A`` in ``unit_pwr`` and every top-level test
     - Fixed. Passes in CI. On a copy of the RTL without the install term, a deliberate test bug that is not in the design, ``unit_pwr`` failed on the model comparison and on ``SkippedTableHits_A``.
   * - DR-21
     - The filter adds a set read and a compare after the index hash, in series with the macro chip enables on the S1 path.
     - check
     - No change. The S1 path class of the synthesis report includes the filter.
     - ``make synth`` (path class ``s1_index_hash``)
     - No change. Met by ``make synth`` on ``98f00b6``, with 1,116.2 ps of slack. The worst path of the class ends at the value store macros.
   * - DR-22
     - A store of 512 sets with six narrow and two wide ways was proposed, so that both wide loads of one window are held. On a loop of 32 windows, each with a conditional and one load, whose write-back buffer evicts every set before its next training, gating reads BTB 1, bimodal 1, tagged 2, value lookup 6 and value fetch 6 macros, 16 in all, against 28 ungated. That is 57%.
     - high
     - Change rejected. The store keeps 1,024 sets of three narrow ways and one wide way, in three-macro rows.
     - ``top_power_reads``, with every read enable counted
     - Rejected. Passes in CI, at 41.2% over the whole set. The loop of the row is not measured on its own.
   * - DR-23
     - With six-macro rows the 12 value macros form two banks. A lookup in one bank leaves one bank for a row fetch and a write-back, so two wide loads a window over more than eight windows fill the training queue in 16 cycles and lose drop marks.
     - high
     - Change rejected. Four banks are kept, and a wide training that loses the wide way allocates nothing and leaves the queue with the landing head.
     - ``top_value_two_per_cycle`` (two loads of one window that are both wide from instance 2,049), ``top_value_wide_swap`` (at least 1,000 losing trainings must land beside the head), ``unit_vp`` (``wideswap`` scenario)
     - Rejected. Partly covered. The named tests pass. No test runs two wide loads a window over more than eight windows. Over sixteen windows of one narrow and one wide load at one block a cycle, ``top_value_mark_burst`` requires dropped trainings, and the stale bits of DR-33 deal with them.
   * - DR-24
     - An eight-way match, a two-of-eight pick and an offset mux would sit in front of the in-flight count, which already failed timing in S3.
     - high
     - Change rejected.
     - ``make synth`` (path class ``value_s3``)
     - Rejected. Met by ``make synth`` on ``98f00b6``, with 520.8 ps of slack.
   * - DR-25
     - Two narrow entries of one set both turn wide in one cycle. Landing both would put two loads in the single wide way and lose an entry without counting a drop.
     - medium
     - A training that takes a way lands alone as the head. The later of the two is judged on the row that the earlier one left, finds ``keep`` at 3 and loses the wide way, so its narrow way is invalidated and exactly one entry ends in the wide way.
     - ``unit_vp`` (``twowide`` scenario, read from the design's rows), ``top_value_wide_pair`` (at least six pairs in the reference model, each landing from two narrow ways and leaving exactly one entry), proof ``vp_landing`` (a pair landed in one cycle keeps one entry per load), assertion ``TwoWaysOneLoad_A`` of ``sbp_vp``
     - Fixed. Partly covered. No top-level test has the earlier of the two entries lose the wide way, which the verification chapter lists under known issues.
   * - DR-26
     - Pointer-heavy code commits two wide loads a cycle, drops trainings and runs out of its four drop marks. Each lost mark started a 256-cycle sweep that emptied the whole value table, so releases stopped again and again.
     - high
     - No drop starts a sweep. A dropped training marks the ways of its set stale (DR-33), which hold releases for that set only until each load's next fresh training lands.
     - ``unit_vp`` (``overflow`` and ``stalepipe`` scenarios, in which no sweep may start, ``overflow`` must keep the entries present at its first drop, and ``ReleaseStale_A`` stops a release of a stale way), ``top_value_mark_burst`` (no sweep starts, a confident quiet entry survives the burst, and at least five blocks with a confident, counted pick meet a stale entry in S3 in the cycle after a drop of its set)
     - Fixed. Passes in CI, with one known issue that the README lists. The count of blocks that meet a stale entry depends on the pipeline timing.
   * - DR-27
     - A window holds a confident load at offset 2, a stride load at offset 5 whose stride breaks every 90 to 150 instances, and a confident load at offset 9, with many blocks in flight. Each time the middle load falls below full confidence the picks move to the outer loads, and each time it climbs back they move to it again. Older records hold no slot for the load that gains the pick, so it stays uncounted until they retire, and with 48 blocks in flight the middle load is released far less often than under a pick in offset order.
     - medium
     - Accepted. The pick stays as the chapter gives it, because a third load that is confident is otherwise never predicted. Counting every candidate of a record instead of its picks would remove the cost at the price of a 16-bit candidate mask per record on the S3 count path. The cost is stated in the value predictor chapter.
     - No test measures the cost of a pick that moves. ``unit_vp`` (``third`` scenario) and ``top_value_pick`` check the pick that was kept, and ``top_value_accuracy`` prints the coverage of each workload program but checks only the accuracy over the set.
     - Accepted and listed. No covering test.
   * - DR-28
     - The index folds the 256 patterns of one load onto 16 entries. A load that repeats 10, 20, 10, 20, 30 from a new entry gets the patterns ``8'he3`` and ``8'h33``, which share an entry but are followed by different slots, so the load never reaches full confidence through the context component. The earlier index gave every pattern of one load its own entry.
     - medium
     - Accepted, because two loads of one window can only be kept apart in 256 entries by giving each offset its own 16 entries. Every rotation of a cycle of up to four distinct values keeps its own entry. The loss is stated in the value predictor chapter.
     - No test has a load whose contexts share an entry. ``unit_vp`` (``cycles`` scenario, two loads whose old indices collide), ``top_value_cycle3``, ``top_value_ring``, ``top_value_stride_cycle`` and ``top_value_cycle_cross`` check that cycles of up to four distinct values keep their context predictions under the new index.
     - Accepted and listed. No covering test.
   * - DR-29
     - The README and the workloads chapter still gave the old pick and index as the reason for the coverage of ``bump_list`` and ``hot_chain``, and the chapter had changed before the RTL, the reference model and the tests.
     - medium
     - The chapter, the RTL, the reference model, the unit scenarios, the top-level test and the documents land together.
     - ``unit_vp``, ``top_value_pick`` and ``top_power_reads_ref`` (the three-load blocks of ``bump_list`` in lockstep), which compare the RTL with the reference model
     - Fixed. Partly covered. The RTL, the reference model and the tests agree in CI. No test checks that the documents agree with them.
   * - DR-30
     - The redirect of the S3 cycle names the S3 block at offset 6, where loads at offsets 5 and 9 are confident and a learning load sits at offset 2. The picks are the loads at 5 and 9, the record is cut to offset 6, and the load at offset 2 gets no slot although one is free, so it stays uncounted while the record lives.
     - low
     - None. Only coverage is lost, and the chapter states that the picks are made before the cut.
     - No test
     - Accepted and listed. No covering test.
   * - DR-31
     - Two windows 2 MiB apart share set and tag. A confident load of the first is now picked in the second window in every case where the offset-order pick took it, so the stale slot that no commit clears is left more often, and the stride value of the load in the first window is one stride high until the record is cleared.
     - low
     - None. Validation catches every such value and requests its flush, which the port model checks in every top-level test.
     - Every top-level test (the port model's value flush check), which checks the flush of every wrong value, though no test is built to reach this case
     - Accepted. Partly covered. No test has two windows that share set and tag.
   * - DR-33
     - A confident stride load drops the training of instance *k* and gets a drop mark, and *V* is the value of instance *k* - 1. With a mark that a timer frees, a commit stall longer than the timer's bound frees the mark while the dropped instance is still missing, and instance *j* is released as *V* + (*j* - *k*)\ *s* while its value is *V* + (*j* - *k* + 1)\ *s*. Without a timer, four loads that stop running after a drop keep all four marks for good. Every later drop then holds its set with no bound in cycles, and when a training of another load ends such a hold, the load whose training was dropped releases values one stride short, each of which costs a value flush.
     - medium
     - A stale bit per value entry, in flops, replaces the drop marks and the holds. A dropped training marks every way of its set stale and takes ``fresh`` from every queued training, a stale way is never eligible, and only a fresh training of the load clears its own bit. Nothing runs out, and no bit is freed by time (see the value predictor chapter, Stale entries).
     - ``unit_vp`` (``stalestop`` scenario, which fails on the RTL of ``88a9634`` with a release one stride short, and ``stalestall`` scenario with a commit stall of 3,000 cycles after a drop), ``top_value_stale_drop`` and ``top_value_stale_stall``
     - Fixed. Passes in CI. ``top_value_stale_drop`` fails on the RTL of ``88a9634`` with a wrong value used by the fifth load and its value flush. ``unit_vp``'s ``stalestall`` and ``top_value_stale_stall`` pass on that RTL too, because its marks have no timer, and they guard the rule against one.
   * - DR-34
     - A window holds X, a block whose taken conditional has a far target, so that the micro-BTB drops it once S3 predicts it taken, and Y, a micro-BTB-resident jump at offset 8. ``CMD.SWEEP`` is written while the loop runs, and the last block of the window in S3 during the sweep is Y. The pipeline wrote the window hints from its S1 enable alone, so Y's forced miss wrote 0 and X's next micro-BTB miss read no bimodal table. When the last block missed the micro-BTB instead, the window got all ones and its next miss read every table.
     - medium
     - The BTB's S3 answer carries a read flag, clear when no macro was read or a sweep forced the miss, and the pipeline writes the window hints only when it is set. The micro-BTB chapter (Window hints) and the BTB chapter (Sweep) state the rule.
     - ``top_btb_sweep_hints`` (three sweeps ended by each kind of block, which fails on the RTL of ``0051a2c`` by its own bimodal read count and by the lockstep comparison), ``unit_pipe`` (``sweep_hints`` scenario), ``unit_btb`` (read flag of every answer, with sweeps that meet blocks read before them), mutant 60
     - Fixed. Passes in CI.
