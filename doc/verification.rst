Verification
============

The top-level testbench is a C++ harness on Verilator 5.052 that drives ``sbp_top`` as the core around it would. It follows a commit trace, so it always knows the correct path, and it feeds the block wrong-path fetches, predecode corrections, backend redirects, value replays, stalls, APB traffic and resets. A port-level model watches the same ports and reports every departure from the port rules of :doc:`interface`. Every test also checks its own figures: counts, targets and bounds taken from the trace and the specification, and every counter read over APB against its definition in :doc:`registers`. Expected values come from the trace, the specification and the reference model, never from the design.

By default the design also runs in lockstep with the reference model of :doc:`reference_model`, which compares every port output in every cycle. Most tests check the design by their own means and keep their meaning with the model turned off. Some take counts from the model and fail with ``+no_ref`` (see :doc:`reference_model`). The five tests that measure a target (``top_zero_bubble``, ``top_redirect_latency``, ``top_value_accuracy``, ``top_power_reads`` and ``top_power_mispredict``) run with ``+no_ref``, so that each target is judged on the design alone. Three twins named with a ``_ref`` suffix (``top_zero_bubble_ref``, ``top_redirect_latency_ref`` and ``top_power_reads_ref``) repeat the first, second and fourth of them in lockstep, ``top_power_reads_ref`` on the first 40,000 instructions of each workload trace (``TARGET_TESTS`` and ``REF_TWINS`` in ``dv/harness/tests.mk``).

Running the tests
-----------------

Every test is a make target that builds the simulator once into ``build/harness/`` (``HARNESS_BUILD`` moves it) and runs it with a fixed seed, random initial state (``+verilator+rand+reset+2``, ``--x-initial unique``) and assertions on (``--assert +define+SBP_ASSERT_ON``). The random initial state is drawn with seed 7, except in ``top_random_2`` to ``top_random_4``, which use 12 to 14 (``HARNESS_STATE_SEED`` in ``dv/harness/tests.mk``).

.. code-block:: sh

   make test-top_zero_bubble
   make test-harness_selftest
   make traces test-top_power_reads

A test prints its progress, the measurements of each program and a final ``PASSED`` or ``FAILED`` line. A design assertion stops the run and fails the test. To change how a top-level test runs, call the simulator that ``make test-<name>`` built, for example ``build/harness/obj/Vsbp_top +test=top_history +traces=build/traces +no_ref``. You can pass ``+no_ref`` to run without the reference model, ``+keep_going`` to run past an assertion (the test still fails), ``+seed=N`` to change the seed, and set ``SBP_VERBOSE=1`` to print every port transfer.

The harness
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Behaviour
   * - Fetch
     - Accepts blocks with a random ``fetch_ready_i``. A block whose start address continues the committed path is on the path, and the harness walks the trace through its predicted range. Every other block is a wrong-path block. A fetch flush drops the named block and every younger one, including a transfer in the same cycle. While a test holds fetch, the block waiting on the port is compared with the path, so that the taken block before it can resolve.
   * - Predecode
     - Three to five cycles after a transfer, compares the block with the static code of the trace. It corrects a predicted CFI that is not a CFI, and an unpredicted jump, call or return before the predicted end. Addresses the trace never reached are plain 2-byte code.
   * - Backend
     - Resolves each on-path block after a random latency and redirects at its first mispredicted instruction. It adds redirects at correct instructions (same path) at a set rate. In ``test-top_value_dr7`` it also resolves and redirects blocks younger than a load whose replay is still pending. In ``test-top_value_inflight`` one block in five is predecoded and resolved in the cycle after its transfer, so that its redirect reaches the pipeline while older blocks are still in S4 and S5.
   * - Rename and writeback
     - Asks for every load of an on-path block on the two lanes, sometimes twice, and uses a value only on a hit. Writebacks carry the trace value on the three ports after a random latency, and some tests stop them for a few hundred cycles at a time to fill the tracker. Every value flush request is answered by a replay redirect at that load.
   * - Commit
     - Up to eight instructions and four lanes a cycle in program order, with random stalls. Nothing younger than a used prediction commits before the cycle after its flush request window or its replay. Some value tests space committed loads two or three cycles apart.
   * - APB
     - A master with setup and access phases that allows one wait state. The random tests add a random access in 5% of the free cycles: reads of ``ID``, ``VERSION``, ``CTRL``, ``CMD``, ``STATUS`` and counter words, a read of an unmapped address and a write to ``ID`` (both must answer ``pslverr``), a write of ``CTRL`` with its own value and a write of ``CMD`` with ``pstrb`` zero (both change nothing).
   * - Fetch stall
     - ``test-top_idle`` holds ``fetch_ready_i`` low for 1,000 cycles in mid-traffic. When every transferred block has finished it reads ``STATUS`` until ``IDLE`` is set (the FTQ is full and S1 holds), waits 40 more cycles, reads ``SRAM_RD_TOTAL``, ``LOOKUP``, ``IDLE``, the five gated-cycle counters and ``STATUS``, reads them again just before the stall ends, and in the first cycle after the stall takes a block and starts an APB read. ``test-top_btb_sweep_hints`` holds ``fetch_ready_i`` low from a cycle that it picks in each sweep until 40 cycles after the sweep ends.
   * - Sweeps
     - ``test-top_sweep`` follows ``STATUS`` through the sweep after reset and writes ``CMD.SWEEP`` in mid-traffic, reading ``UPDATE_DISCARD`` before the write and after the sweep ends.
   * - Reset
     - Reset in mid-traffic, random inputs during reset, and in the first cycle after reset a backend redirect, a predecode correction, a rename request, a writeback and an APB read. Nothing is in flight in that cycle, so the redirect and the correction must be ignored, the rename request must miss and the writeback must be dropped. No commit is sent, because a commit for an index not in flight is a protocol error. The trace resumes at the first instruction not yet committed, which is also the boot address.
   * - Watchdog
     - A run fails when no instruction commits for 4,000 cycles.

The harness drives the meetings that :doc:`interface` settles in its collision table. A predecode correction reaches the port in the cycle of the S3 override of its block (``test-top_override``). A backend redirect at a load's own offset is sent in the cycle of that load's mismatching writeback, and redirects younger than a load with an outstanding value flush request are sent before its replay (``test-top_value_dr7``). A writeback is sent in the cycle of the redirect that squashes its load (``test-top_value_squash`` and the random tests). Writebacks carry tags that no tracker entry holds (``test-top_predictors_off`` and the first cycle after reset). A 4-byte non-CFI instruction sits at offset 15 (``test-top_straddle`` and ``test-top_predictors_off``).

When a predecode correction meets the S3 override of its block, the block is sent again and the correction's fetch flush names the next index, often in the same cycle. The harness keeps the block sent in that cycle, because it is older than the flush index. With 48 blocks in flight, the flush after a redirect to the youngest names the oldest block's index, and the harness then drops nothing.

Programs
~~~~~~~~

The workload traces come from ``make traces`` (see :doc:`workloads`). The directed programs are generated by the harness itself (``dv/model/sbp_trace.cc``), so that a test owns the exact pattern it relies on. A generated program marks the instructions that its test measures (``branch``, ``dispatch``, ``return`` or ``load``), and it lists the instances at which a marked load changes its value pattern.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Program
     - Content
   * - ``loop``, ``calls``, ``recursion``, ``jumptable``, ``stride``, ``straddle``, ``mixed``, ``pairs``, ``breaks``
     - Small loops, a caller of a leaf, recursion 32 and 40 deep, switch dispatch, strided and crossing loads, 4-byte CFIs at offset 15, 96 small functions, two loads per block, and stride runs broken at random.
   * - ``bias``
     - 24 conditional branches in their own windows. Half are taken in 15 of 16 instances and half in 1 of 16.
   * - ``dispatch``
     - An indirect jump that visits six handlers in a fixed order of twelve, so that the last two targets fix the next one.
   * - ``hot_loop``
     - A one-window loop with a branch that is never taken for 3,000 iterations and then always taken.
   * - ``ras_edges``
     - At call depth 0 a random branch skips a return whose link no call set, and at the bottom of recursions 31 and 34 deep a random branch calls a leaf. Wrong paths therefore pop an empty stack and push onto a full one.
   * - ``rvc_edge``
     - A taken and a never-taken compressed branch in the last halfword of a window, and an always-taken 4-byte branch that straddles.
   * - ``cycle3``, ``ring``
     - A load that cycles through three values with no common stride, and a pointer chase around a ring of three nodes with a data load beside it.
   * - ``stride_cycle``, ``cycle_cross``
     - A stride load that turns into a cycle of three values after 3,000 instances, and a cycle of three values that holds a wide value, then only narrow ones, then the wide one again.
   * - ``stride_cross``, ``stride_one``, ``pairs_long``
     - Stride loads across +32,767 and -32,768 in both directions, one stride load per block, and two stride loads per block for 16,000 blocks.
   * - ``loop_exit``, ``block_ring``
     - An inner loop of eight iterations whose exit only history predicts, and 160 blocks in a ring with branches of period 1, 2 and 3.
   * - ``tage_useful``
     - Five branches in windows that differ only in bits the tagged-table index does not use (window bits 20 to 18, and two of them with every index bit of the window inverted), so that with the same history they share every tagged set and differ in tag. An indirect jump picks one of them after the same ten history bits, newest first *a*, 1, 0, 1, 0, *b*, 1, 0, 1, 0, where *a* and *b* are set by random branches. Two holders follow *a*, which table 0 sees, and two follow *b*, which only table 1 sees. The victim follows *a*. The bit that the running branch follows is chosen against that branch's bimodal counter, which the generator tracks, so the bimodal base never predicts it and every tagged entry that does becomes useful. The holders run alone for 400 iterations (the holders of *a* alone in the first 100, so that they own the table 0 sets first), then for 1,500 iterations together with the victim (one in nine), and the victim then runs alone for 300 iterations.
   * - ``wide_swap``, ``wide_pair``, ``mark_burst``
     - Two wide loads of one window whose first stops, two narrow loads of one window that turn wide together, and a burst of pointer loads over sixteen windows (see their tests below).
   * - ``random``
     - Four layers of four functions, each of random length, made of straight code, loads (stride, alternating, constant and random wide values), forward branches (fixed, alternating and random), one inner loop, and direct and indirect calls into the next layer. A stride load jumps by 4,096 once in 250 instances, so that some used values are wrong and replay. The seed fixes the program.

What the model checks
---------------------

The port model is exact for these rules:

* indexes are transferred in order modulo 48, and an index is reused only after its block finished, with every older block finished first;
* the shape of every block (end offset, taken CFI, straddle) and the fall-through start of the block after a not-taken block. A not-taken block may end before the window end only when a not-taken backend redirect named it while it waited on the fetch port;
* a fetch flush naming the redirected index plus one in the cycle after every accepted redirect, and an S3 override flush naming a transferred block, which is then sent again with the same start. A block transferred in the flush cycle of a redirect is dropped when it is the flush index or younger, and kept when it is the redirected block itself;
* a redirect of the block that waits on the fetch port (never transferred, or sent again by an S3 override in the cycle of the redirect) is applied to that block, which shows exactly the corrected range and its own start from the apply cycle until it is transferred, and the corrected path follows it;
* the first block of the corrected path on the fetch port by cycle *t+2* with the redirect target as its start, by *t+3* for a correction that met the S3 override of its block (one cycle later for every cycle in which the block sent again waits on a stalled fetch port, because it must move first), and for a second redirect to the youngest entry of a full FTQ (48 blocks in flight) no later than two cycles after the commit that completes the oldest block, which is the cycle in which the FTQ allocates after the first retire. A correction that meets the override always names the youngest entry, because the override squashed every younger block, so with 48 blocks in flight it waits for that retire too and is held to the later of the two bounds. When the redirected block itself waits on the port in the apply cycle, the bound moves by one cycle for every cycle in which it waits;
* a predecode correction that met an S3 override is applied to the block sent again, and the fetch flush after it follows within two cycles;
* an index counts as in flight from the cycle after its block was first offered on the fetch port, so a redirect in the first cycle of an offer, and in the first cycle after reset, must be ignored;
* backend-over-predecode priority when both arrive in one cycle;
* redirects for indexes that are not in flight are ignored (never sent, squashed, or retired at least nine cycles plus the queue position after the last older commit);
* in ``test-top_redirect_race``, where no value flush request can hold a retire, the head retires in the cycle after its last commit and at most one block retires a cycle, so a request for a block that retires in the request cycle or the next must be ignored and one for a completed block that retires later must be applied;
* a value flush request exactly one cycle after a mismatching writeback, naming the oldest mismatch and carrying the written-back value, and never after a matching writeback or for a load squashed in the writeback cycle;
* commits only for indexes in flight, in program order, packed from lane 0;
* a rename hit only on a lane that made a request in the cycle before;
* the rename answers of one load: both lanes of one cycle get the same answer, a miss may be followed by a hit only when it was asked less than five cycles after the block first appeared on the fetch port, and from the first hit every answer repeats its value and tag up to the cycle of the writeback and misses after it (``test-top_value_rename_early``);
* a 4-byte non-CFI at offset 15 stays in the block where it starts, that block is not marked as straddling, and the next block starts at the window end inside the instruction;
* with every predictor disabled by ``CTRL``, every block is a next-line block and no SRAM read counter moves;
* never more than 64 used predictions wait for their writeback (``test-top_value_tracker_full``);
* no instruction commits earlier than four cycles after the first cycle in which its block was offered on the fetch port, and no load with a rename hit commits before the cycle of the writeback with that hit's tag. The ports do not show whether the core used a hit, so the model counts every hit as used, which holds for the harness core;
* no output is active while the block is in reset, from the second cycle of the power-on reset on.

``test-top_redirect_waiting`` sends backend redirects to a block held on a stalled fetch port and to a block that an S3 override sends again in the cycle of the redirect. Predecode corrections of a waiting block are checked by ``test-harness_selftest`` only.

Every counter is read at the end of a run without resets and compared with its definition in :doc:`registers`. The run first drains for 200 cycles, so that the FTQ fills with blocks past the trace end and lookups stop. The harness then stops all port traffic (``fetch_ready_i`` low, no redirect, commit, rename or writeback), reads every counter, and reads the event counters a second time. A counter that moved between the two reads fails the run, because the comparison is exact only when every counter of it was read at a quiet point. ``CYCLE``, ``IDLE`` and the gated-cycle counters keep counting at that point and are not read twice.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Expected value
   * - ``COMMITTED``
     - Instructions the harness committed.
   * - ``REDIRECT_BACKEND``, ``REDIRECT_PREDECODE``
     - Redirects and corrections that the model saw accepted (followed by their fetch flush).
   * - ``REDIRECT_IGNORED``
     - Redirects and corrections that the model saw ignored.
   * - ``MISPREDICT_COND``, ``MISPREDICT_IND``, ``MISPREDICT_RET``
     - Accepted backend redirects of that kind whose direction at the offset differs from the fetched block, or whose taken target differs from the start of the next fetched block. A taken redirect of the youngest block has no next block to compare with, so it widens the allowed range by one.
   * - ``VP_USED``
     - Rename answers with ``hit`` set, on every lane and for every repeated request.
   * - ``VP_CORRECT``
     - Writebacks whose value equals the value handed out with their tag. Writebacks of squashed loads and writebacks with unknown tags are not counted.
   * - ``VP_FLUSH``
     - Cycles with ``vflush_valid_o`` set.
   * - ``CYCLE``
     - Cycles from the first cycle after reset to the cycle before the capture (setup) cycle of the read.
   * - ``SRAM_RD_TOTAL``
     - The sum of the seven SRAM read counters.
   * - ``LOOKUP``, ``OVERRIDE``
     - At least the blocks transferred for the first time, and at least the override flushes (a block overridden before its transfer raises no flush).
   * - ``IDLE``, ``GATED_PIPE`` to ``GATED_VPV``
     - At most ``CYCLE``. ``test-top_idle`` checks them exactly over a stall.

``UPDATE_DROP``, ``UPDATE_DISCARD`` and ``TRAIN_DROP`` count events that are not visible at the ports, so they are reported at the end of a run. ``test-top_value_two_per_cycle`` requires ``TRAIN_DROP`` to be zero, ``test-top_sweep`` requires ``UPDATE_DISCARD`` to rise over a sweep with blocks retiring, and ``test-top_bimodal_bias`` allows one extra misprediction for every dropped update.

Top-level assertions
--------------------

``sbp_top_sva`` checks the three invariants of the requirements on the design while the harness runs. It is bound into ``sbp_top`` with ``bind`` and reads the history, return-stack, FTQ and value-store state through hierarchical references in the bind connections. The file is listed in ``rtl/sbp.f`` after ``sbp_top.sv``, and everything in it is compiled only with ``SBP_ASSERT_ON``, so lint without the define, ``make elab`` and synthesis read an empty file. Every top-level test runs it, because the harness is built with assertions on.

Each check keeps its own copy of the state it needs, taken when the state is created, and never reuses the expressions of the unit that it checks. The history and return-stack checks are clocked by the pipe group clock, the value-store check by the value group clock and the FTQ checks by ``clk_i``. All of them are disabled during reset.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Check
   * - ``FoldsFromBuffer_A``
     - In every cycle, the sixteen folded registers equal the folds of the global buffer at its write position, recomputed by XOR of fold-width chunks of the newest bits.
   * - ``RedirectGlobalHistory_A``
     - In the cycle after a redirect, the global write position and the newest 640 global history bits equal the copy taken when the redirected entry was allocated, with the corrected push appended.
   * - ``RedirectPathHistory_A``
     - In the cycle after a redirect, the path write position and the newest 64 path bits equal the copy taken at allocation, with the two path bits of the target appended when the redirect is taken and is not a replay.
   * - ``RedirectReturnStack_A``
     - In the cycle after a redirect, the stack pointer, the depth and (when the depth is not 0) the top address equal the checker's 32-level stack. The checker restores that stack from the copy it took when the redirected block was in S3 and applies the corrected call or return.
   * - ``RedirectReturnLevels_A``
     - In the cycle after a redirect, every level of the design's stack below its depth, top included, equals the same level of the checker's stack. The checker reads the design's levels the way its pops would: a live queue entry gives its address and its link to the next level, and any other level comes from the committed stack one position down each time.
   * - ``ReturnStackFollows_A``
     - In every other cycle, the same comparison against the checker's stack, which follows the S3 pushes and pops.
   * - ``ValueEntryUnique_A``
     - No row written into the write-back buffer, by a landing or by the install of a fetched row, holds two valid ways (narrow or wide) with the same tag and offset.
   * - ``FtqRetireOldest_A``
     - Every retire names the oldest live entry of a scoreboard that numbers the allocations.
   * - ``FtqCutLive_A``
     - Every redirect and accepted override names a live entry.
   * - ``FtqAllocFree_A``
     - No allocation takes an index that is live.
   * - ``FtqLiveMatch_A``
     - In every cycle, the valid bits of the FTQ equal the live set of the scoreboard. A redirect or an accepted override removes every live entry allocated after the named one, and a retire removes the retired entry.

Every row that reaches a value macro passes through the write-back buffer, so checking the buffer writes covers the whole table without reading it. In each cycle the checker shifts both history buffers once, XORs 256 chunks for the folds and scans the 48 scoreboard entries. It copies 704 history bits at every allocation and a 1,515-bit stack for every block in S3. It reads the 32 levels of the design's stack in every cycle for the check after a redirect. The copies hold 48 entries each and exist in simulation only.

Each assertion was shown to fire on a deliberate fault applied to a copy of the RTL outside the project. These faults are test bugs and are not part of the design. Each copy was run with ``+no_ref``, so that the invariant checks of the reference model could not stop the run first. The cycle is the one that the harness reports for the first failure. The rows with ``unit_ftq`` ran that unit testbench on the copy at the package depth instead, and name the first cycle and seed at which its comparison with its own model failed. The two rows of the update engine were run on its unit testbench, which has no reference model to turn off.

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - Deliberate fault (copy of the RTL only)
     - Test
     - Assertions that fired
   * - ``sbp_hist``: bit 0 of the tag fold of the first table inverted after every redirect
     - ``top_redirects``
     - ``FoldsFromBuffer_A`` at cycle 14, with the unit's ``FoldsMatchRecompute_A``
   * - ``sbp_hist``: a redirect writes no path bits
     - ``top_redirects``
     - ``RedirectPathHistory_A`` at cycle 14, and no design assertion
   * - ``sbp_ftq``: a redirect carries the history checkpoint of the next index
     - ``top_redirects``
     - ``RedirectPathHistory_A`` at cycle 40, and with ``+keep_going`` ``RedirectGlobalHistory_A`` from cycle 1,895, and no design assertion
   * - ``sbp_ras``: the restored stack pointer is one above the checkpoint
     - ``top_ras_recursion``
     - ``RedirectReturnStack_A`` at cycle 14, with the unit's ``RedirectRestore_A``, then ``ReturnStackFollows_A``
   * - ``sbp_ras``: a call applied by a redirect over a live queue entry links its own entry to the level below that entry, so every level under the new top moves up by one
     - ``top_ras_recursion``
     - ``RedirectReturnLevels_A`` at cycle 33. With ``+keep_going`` it fired after 17 redirects before ``ReturnStackFollows_A`` first fired at cycle 1,118, when a moved level came back to the top, and ``RedirectReturnStack_A`` never fired. ``top_ras_calls`` passed on this copy with no check firing.
   * - ``sbp_ras``: an S3 push stores its return address plus 2
     - ``top_ras_calls``
     - ``ReturnStackFollows_A`` at cycle 288, and no design assertion
   * - ``sbp_vp_pkg``: a narrow entry that turns wide keeps its narrow way valid
     - ``top_value_cross``
     - ``ValueEntryUnique_A`` at cycle 377, one cycle before the value predictor's ``TwoWaysOneLoad_A``
   * - ``sbp_ftq``: the head advances by two at a retire
     - ``top_random_1``
     - ``FtqLiveMatch_A`` at cycle 22, then ``FtqRetireOldest_A`` at cycle 26 with the unit's ``RetireInOrder_A``
   * - ``sbp_ftq``: a cut leaves the entry after the named one valid
     - ``top_random_1``
     - ``FtqLiveMatch_A`` at cycle 12, with the unit's ``AllocIntoValid_A``
   * - ``sbp_ftq``: ``alloc_ready_o`` tied high
     - ``top_latency_full``
     - ``FtqAllocFree_A`` at cycle 1,052, with the unit's ``AllocIntoValid_A`` and the port model's report of a reused index
   * - ``sbp_ftq``: a request is applied without the in-flight and valid checks
     - ``top_ignored``
     - ``FtqCutLive_A`` at cycle 70, one cycle after the port model's report of a redirect that was not ignored
   * - ``sbp_ftq``: a request is applied without its apply-time checks, so an entry squashed or retired in the request cycle, or retired in the apply cycle, is still redirected
     - ``unit_ftq``
     - The testbench's output comparison at cycle 51 of seed 1 (``redirect_valid_o``, ``fetch_flush_valid_o`` and ``perf_redirect_backend_o`` set, ``perf_redirect_ignored_o`` clear), then the unit's ``RequestLiveFromStatus_A``
   * - ``sbp_ftq``: as above, with only the squash and retire of the request cycle left unchecked
     - ``unit_ftq``
     - The unit's ``RequestLiveFromStatus_A`` at cycle 463 of seed 1, which stops the run. On a copy of the RTL before that assertion was added, the testbench's output comparison failed at cycle 462 (a predecode request applied instead of ignored).
   * - ``sbp_ftq``: as above, with only the retire in the apply cycle left unchecked
     - ``unit_ftq``
     - The testbench's output comparison at cycle 51 of seed 1, as for the whole fault (the testbench then ran on and counted 6,196 comparison errors; it now stops at the first failing cycle)
   * - ``sbp_upd``: ``busy_o`` without its buffer-row term
     - ``unit_upd``, seed 1
     - The testbench's check of a bank request with the engine clock stopped, at 536,565 ns in the agemark phase. The marked row never reaches its macro, and ``RowsNeedWork_A`` fails at 566,775 ns, when the next record clocks the engine again
   * - ``sbp_upd_wbb``: a fill for the next key starts whether or not the lane has a next operation
     - ``unit_upd``, seed 1
     - ``RowsFillForWork_A`` at 75 ns, in the sparse phase

The holds of lost drop marks, which the stale bits of the value predictor have since replaced, were checked the same way on the ``holdpipe`` scenario of ``unit_vp`` (seed 1) of commit ``8914c37``, with two deliberate faults applied to copies of the RTL outside the project. Both are test bugs and not part of the design. Both remove the checks of a set becoming held in S3 and S4, which kept a pick out of S4 and S5 when its set became held while the block was past S3. The first two rows below are kept as the record of that design, and the faults of the stale bits are in the value predictor chapter (Planted faults). The wide-way rule was checked in the same way on seed 1 of three scenarios. The cycle is the testbench's cycle after the reset sweep.

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - Deliberate fault (copy of the RTL only)
     - Test
     - Result
   * - ``sbp_vp``: picks are checked against the hold bits in S3 only
     - ``unit_vp``, ``holdpipe``
     - ``ReleaseHeld_A`` at cycle 431, and the run stops
   * - ``sbp_vp``: the same, with ``ReleaseHeld_A`` removed as well
     - ``unit_vp``, ``holdpipe``
     - Fails with 187 errors: 186 releases for a held set from cycle 431, and one wrong stride value of a load whose mark was lost (1,432 released, 1,425 committed, at cycle 460)
   * - ``sbp_vp_pkg``: a training that leaves its load in the wide way does not set ``keep`` to 3
     - ``unit_vp``, ``wideswap``, ``pairs`` and ``twowide``
     - ``NewResidentNotKept_A`` at cycle 14 in ``wideswap`` and ``pairs`` and at cycle 719 in ``twowide``, and the run stops
   * - ``sbp_vp_pkg``: the same, with ``NewResidentNotKept_A`` removed as well
     - ``unit_vp``, ``wideswap``, ``pairs`` and ``twowide``
     - ``wideswap`` fails with 14 errors: from cycle 16 the second load takes the wide way 13 times at its first training after the first load's (the bound names the fourth), and 787 trainings are dropped. ``twowide`` fails with 764 dropped trainings, no pair of loads turning wide together and 15 takeovers. ``pairs`` passes, because its resident is confident whenever the other load wants the way, so ``keep`` is never needed

The checks read internal names of the units (for example ``ghist_q``, ``ptr_q``, ``top_addr``, ``valid_q`` and ``wbb_write_row``). A unit change that renames one of them stops the harness build rather than silencing the check. The history comparison covers the newest 640 global bits and the newest 64 path bits, which are all that the design reads.

Before ``top_redirect_race`` existed, no top-level test sent a request whose entry is squashed or retired between the request and its apply, so a deliberate fault that dropped only the FTQ's valid check at apply time passed ``top_redirects``, ``top_random_1``, ``top_ignored`` and ``top_history``. The FTQ unit testbench catches that fault and each half of it (see the table above). Run against the reference model alone, on a copy of ``RefFtq`` whose apply kept only the in-flight check, ``top_redirect_race`` failed at its first racing request (cycle 15), and on a copy that dropped only the retire check it failed at cycle 39. These copies are test bugs and are not part of the model.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Target
     - What it runs and checks
     - Cover point
   * - ``test-harness_selftest``
     - The harness, the port model and the lockstep comparison against the reference model without RTL, broken port sequences that the port model must report, and legal sequences that it must accept: a correction that met an override with the block sent again stalled, renames that miss before the release and after the writeback, a not-taken backend redirect of a block waiting on the port and of a block sent again by an S3 override in the redirect's cycle (transferred in the flush cycle or stalled), a corrected path overridden in the cycle of its first offer, a redirect of a new block that follows a voided one with the same index and start, a younger block dropped in the flush cycle, and load commits at the limits of both commit rules. The lockstep comparison must report a model whose fetch block, fetch valid, fetch flush, rename answer, value flush, ``pready``, update record valid or update record was changed in one cycle.
     - every broken sequence caught, no false alarm
   * - ``test-top_zero_bubble``
     - A taken loop resident in the micro-BTB and the ``ubtb_loop`` workload trace, fetch never stalled, fast resolve. Each program must reach 0.95 committed blocks per unstalled cycle on its own.
     -
   * - ``test-top_redirect_latency``
     - ``mixed`` and ``jumptable`` with fetch never stalled and redirects at 5% of blocks. The longest time from a backend redirect to the first block of the corrected path must be at most two cycles.
     - 1,000 latency samples
   * - ``test-top_value_accuracy``
     - Every workload trace once, with the reset configuration. At least 99.5% of the validated predictions must be correct over the set. Every used value is validated by one writeback, also on a path that is squashed later. Coverage and accuracy are printed per program.
     -
   * - ``test-top_power_reads``
     - Every workload trace with ``GATE_EN`` set and clear. Gated ``SRAM_RD_TOTAL`` per 1,000 committed instructions must be at most 50% of ungated over the set. Per-program figures are printed.
     -
   * - ``test-top_power_mispredict``
     - The same runs. Conditional mispredictions per 1,000 instructions with gating must be at most 1% above those without, over the set. Per-program figures are printed.
     -
   * - ``test-top_override``
     - S3 overrides with younger blocks in flight, and predecode corrections two to four cycles after the transfer, so that some reach the port in the cycle of the S3 override of their block.
     - 20 override flushes, 3 corrections meeting an override
   * - ``test-top_redirects``
     - Every redirect source, with predecode corrections forced into the cycle of each backend redirect.
     - 20 predecode corrections, 20 backend redirects, 3 collisions, 1 override flush, 1 replay
   * - ``test-top_latency_full``
     - Commits held until 47 blocks are in flight, then a redirect to the youngest (checked at *t+2*), then a second redirect to the youngest of 48 while commits stay held for 12 more cycles. Its corrected block must be on the fetch port no later than two cycles after the commit that completes the oldest block.
     - 2 redirects to the youngest of 47, 1 of 48 with its bound met
   * - ``test-top_ras_calls``
     - A caller that calls a leaf 40 times. No return is mispredicted more than twice at one address.
     -
   * - ``test-top_ras_recursion``
     - Recursion 32 and 40 deep with wrong-path calls and returns.
     - 100 wrong-path blocks
   * - ``test-top_tage_useful``
     - Program ``tage_useful`` with fetch never stalled and resolve within 3 to 5 cycles. While the holders run, at least three in four victim instances must be mispredicted, and none of its last 100 instances alone. In the reference model the run follows every victim record that asks for an allocation (no tagged provider and a wrong direction) and reads each candidate row as the next lookup would see it, from the update engine's buffered copy or else the macro. At least 100 requests must find every candidate row holding two valid, useful entries of other tags, entries of other branches in those rows must lose one step of usefulness at least 50 times outside an ageing pass, the update engine must start an ageing pass, and after its start a victim entry must appear in a candidate row and a victim record must hit there. No register counts allocations or ageing, so these figures come from the model, and the lockstep comparison checks that the design agrees at the ports and in every update record.
     - 100 victim allocations meeting full candidate rows, 1 ageing pass, 1 victim allocation after it
   * - ``test-top_ras_edges``
     - Program ``ras_edges``. The harness runs the 32-level stack of the return-stack chapter over the committed path, resetting it with every reset. A return whose target that stack holds must never be mispredicted, whatever the wrong paths pushed or popped.
     - 100 pops of an empty stack and 100 pushes onto a full one on the committed path, 100 wrong-path blocks
   * - ``test-top_ret_no_stack``
     - Program ``calls`` (20,000 instructions) with ``CTRL.RAS_EN`` clear. The BTB stores a distance of zero for a return, and such a slot has no target, so every return must fall through. The run follows the reference model's S1 blocks that enter the FTQ and its S3 final predictions, and no block may be predicted taken to the address of its own CFI. The count is taken from the model, so the test fails with ``+no_ref``, and the lockstep comparison checks that the design agrees at the ports. On the RTL before the zero distance marked a slot without a target, the lockstep comparison failed at cycle 290, where the design flushed after predicting a return taken to itself.
     - 1,000 returns in S3 final predictions
   * - ``test-top_history``
     - Redirects at a correct instruction in 20% of the blocks, fetch stalled 30% of cycles.
     - 200 such redirects
   * - ``test-top_straddle``
     - 4-byte branches and jumps at the last halfword of a window, and 4-byte non-CFI instructions at offset 15.
     - 20 straddling blocks, 20 blocks with a non-CFI at offset 15, 20 blocks that start inside one
   * - ``test-top_rvc_edge``
     - Program ``rvc_edge``. After 64 instances, none of its three branches may be mispredicted in direction or target.
     - 20 straddling blocks
   * - ``test-top_bimodal_bias``
     - Program ``bias`` with ``TAGE_EN`` and ``GATE_EN`` clear, so that the bimodal base predicts alone and reads for every block. A saturated 2-bit counter mispredicts exactly the minority outcome of a 15-of-16 branch, so after 64 instances of each branch the instances with a wrong direction may not exceed the minority outcomes plus ``UPDATE_DROP``.
     -
   * - ``test-top_ittage_dispatch``
     - Program ``dispatch``. After 300 dispatches at most 2% may be mispredicted. Each target follows from the path history of the last dispatches, so only an alias in index and tag can still mispredict, while a last-target predictor would miss every dispatch.
     -
   * - ``test-top_new_branch``
     - Program ``hot_loop`` at one block a cycle, so that lookups read the loop's banks in every cycle. Once the new branch has been taken 64 times it may not be mispredicted again.
     -
   * - ``test-top_reset``
     - Three resets in mid-traffic with every input port active in the first cycle after reset.
     - 3 resets, 4 first cycles
   * - ``test-top_sweep``
     - ``stride`` and ``mixed``. ``STATUS`` must show every sweep bit early in the sweep after reset and in each of two sweeps requested by ``CMD.SWEEP`` in mid-traffic, and clear them within 272 cycles of the write (256 rows and the read). ``UPDATE_DISCARD`` must rise over every sweep.
     - 10 blocks retiring during every sweep
   * - ``test-top_btb_sweep_hints``
     - A program that the test builds itself. Window W holds X, which ends with an always-taken conditional branch to F, 2 MiB away, and Y at offset 8, which ends with a near jump into a chain of 45 near jumps back to X. Once S3 predicts X taken, the micro-BTB cannot hold it, and it keeps Y. Fetch is held until ``STATUS`` shows the sweep after reset over. When the loop runs with X missing the micro-BTB, hitting the BTB and reading the hints of W (``has_cond`` and ``has_far``), the test writes ``CMD.SWEEP`` and holds ``fetch_ready_i`` low until 40 cycles after the sweep, so that the queue fills and S1 holds before X comes round. A write that starts as F enters S1 leaves Y, a micro-BTB hit, as the last block of W in S3 during the sweep. With fetch held from the first chain block on, the last one is X, a micro-BTB miss. Sweeps are written until three of each ending are measured, 16 at most. ``STATUS.BTB_SWEEP`` must read set exactly from the second cycle after the write for 256 cycles, at four reads around the start and the end. W must keep its hints, so ``SRAM_RD_BIM`` must rise by 1 and ``SRAM_RD_ITTAGE`` by 0 between a read during the hold and reads from the cycle after the first lookup of X after the release. The reference model places the sweeps, names the last block of W and finds that lookup, so the test fails with ``+no_ref``. On the RTL of commit ``0051a2c``, before the read flag, the test failed at its first sweep by its own check, with ``SRAM_RD_BIM`` rising by 0, and by the lockstep comparison of that read. A copy of the test that aims its first sweep at X failed there with ``SRAM_RD_ITTAGE`` rising by 3.
     - 2 sweeps ended by Y and 2 ended by X, each measured
   * - ``test-top_idle``
     - ``mixed`` with fetch stalled for 1,000 cycles in mid-traffic. Over the quiet part of the stall ``SRAM_RD_TOTAL`` and ``LOOKUP`` must not move, ``IDLE`` and every gated-cycle counter must rise by exactly the cycles between their reads, and ``STATUS`` must show ``IDLE`` set and every clock enable low. A block must be taken in the first cycle after the stall, together with an APB read.
     -
   * - ``test-top_idle_forced``
     - As ``test-top_idle`` with ``CTRL.CLK_FORCE`` set: no SRAM read or lookup, but every clock enable high in ``STATUS`` and no gated-cycle counter moving.
     -
   * - ``test-top_gating_loop_exit``
     - Program ``loop_exit`` with ``GATE_EN`` set and clear. Conditional mispredictions per 1,000 instructions with gating may be at most 1% above the run without.
     -
   * - ``test-top_gating_ubtb_overflow``
     - The same check on ``block_ring``, whose 160 blocks do not fit the micro-BTB.
     -
   * - ``test-top_value_stride``
     - Stride loads with several instances in flight across redirects, and values that cross between narrow and wide.
     - 1,000 used, 1 flush request
   * - ``test-top_value_cross``
     - Program ``stride_cross``. No used value may be wrong except within 64 instances of an array restart, and after two passes each load must be used for at least half of its instances.
     -
   * - ``test-top_value_inflight``
     - Program ``stride_one`` with fetch never stalled, redirects at 5% of blocks, writebacks 4 to 20 cycles late, and one block in five resolved in the cycle after its transfer. No used value may be wrong, and after 500 instances at least half must be used. The run counts, in the reference model, the redirects that reach the pipeline while a block older than the redirected entry is in S4 or S5, and the lockstep comparison checks every output after them.
     - 3 used instances of the load waiting to commit at a redirect, 20 redirects to an entry younger than a block in S4 or S5
   * - ``test-top_value_cycle3``
     - Program ``cycle3``. No used value may be wrong, and after 500 instances at least half must be used. Only the context component can predict it.
     -
   * - ``test-top_value_ring``
     - Program ``ring``, with the same checks on the pointer load and the data load.
     -
   * - ``test-top_value_stride_cycle``
     - Program ``stride_cycle``. No used value may be wrong more than 64 instances after the change, and at least half must be used in both phases after 500 instances of each.
     -
   * - ``test-top_value_cycle_cross``
     - Program ``cycle_cross``, with the same checks in each of its three phases.
     -
   * - ``test-top_value_two_per_cycle``
     - Program ``pairs_long`` at one block a cycle, with fetch held until the sweep after reset has ended, because a training offered during a sweep counts as dropped. The harness must commit at least 1.9 loads a cycle over at least 10,000 cycles, and ``TRAIN_DROP`` must read zero. Both loads are wide from their instance 2,049, and one of them must be used for at least half of its instances from 500 instances later. The coverage of both loads is printed.
     - 10,000 cycles
   * - ``test-top_value_wide_swap``
     - Program ``wide_swap``: two wide stride loads of one window for 3,000 iterations, then only the second for 5,000. While both run, the first must be used for at least half of its instances after 500 and the second never. In the reference model the second must take the wide way exactly once, at its fifth training after the first load's last (its fourth when the first was below full confidence), must not be released before that and must be released at least 100 times after it, and at least 1,000 losing trainings must land beside the head. The second load must be used for at least half of its instances from 500 after the first stops.
     - 1,000 paired losing trainings, 100 releases after the take
   * - ``test-top_value_wide_pair``
     - Program ``wide_pair``: two loads of one window with random narrow values that turn wide in the same iteration, and narrow again, in segments of 500 iterations. For every cycle in which both commit their first wide values from narrow entries, the reference model must land both trainings from two different narrow ways and leave exactly one of them in the wide way and the other in no way of the set. No used value may be wrong outside the 64 instances after a change.
     - 6 such pairs, 200 releases of the load in the wide way
   * - ``test-top_value_wide_age``
     - A program that the test builds itself: one window with a wide stride load (the resident) ahead of two loads that turn wide together from narrow entries, one iteration at a time, run at full fetch with at most one load committed a cycle. In six rounds the resident reaches full confidence, and the earlier load then ages it to ``keep`` 0 and confidence 6, so that the later load takes it. In six the resident trains only five times and stays below full confidence, and the later load takes it as the fourth training after the earlier ages ``keep`` to 0. In six more the earlier load alone takes it as the fourth. In the reference model every training that wants the wide way must take it or age the resident by one step as :doc:`units/vp` (Wide way) describes, and a loser must keep no way. Every training that leaves its load in the wide way must set ``keep`` to 3. When the earlier narrow entry loses, the later must be judged on the row that the earlier left. A resident must be taken by exactly the fourth training of other loads after its own last when it was below full confidence then, and by the fifth otherwise. Every new resident of a counted case must be released at least 20 times while it holds the way. No training may be dropped by a full queue, and no used value may be wrong outside the 64 instances after a change.
     - 20 pairs whose earlier entry loses, 10 of them taken by the later only because of that ageing, 10 residents below full confidence taken by the fourth training
   * - ``test-top_value_mark_burst``
     - Program ``mark_burst``: sixteen windows, each with a constant or stride load and a pointer load with random wide values. The first loads warm up alone, then both loads of every window run at one block a cycle over more sets than the value buffer holds, so that the queue fills and drops trainings. Commit stalls in 5% of the cycles vary the number of blocks between a committing block and the block in S3. A quiet stride load in its own window runs before and after the burst and must be used for at least half of its first 100 instances after it. No committed load may use a wrong value, and no released value may fail validation. In the reference model no sweep may start after reset, the quiet entry must keep full confidence while it is not trained, every way of a dropped training's set must be stale after the drop, every landing must leave its stale bit as Stale entries in :doc:`units/vp` gives it, at least one fresh landing must clear a stale entry and at least one landing from before a barrier must leave its entry stale. At least five blocks must have a confident, counted pick in S3 in the cycle after a drop of its set, none of these picks may be eligible or released, and no pick that was stale in S3 may be released.
     - 1 dropped training, 1 fresh landing on a stale entry, 1 stale landing from before a barrier, 5 blocks with a confident pick in S3 in the cycle after a drop of its set
   * - ``test-top_value_stale_drop``
     - A program that the test builds itself. A burst is a straight run of 32 windows with two random loads each, which fetch predicts at one block a cycle on its first pass, and it falls through into the window of the load that must drop. That window starts with two confident stride loads, which take both picks and hold commit until their writebacks, and then a random load and the load that must drop, which commit together so that the latter is offered second into a full queue. Four stride loads warm up at a slow pace and then each drop their last training in such a burst and never run again. A fifth stride load shares a window with another stride load (the other load at byte 0, ending its own block, and the fifth at byte 20) and drops one training in a second burst. In the tail the other load runs 20 plain blocks ahead of the fifth, so that its training lands well before the fifth's next one. No committed load may use a wrong value, no value flush may be taken and no released value may fail validation, and the fifth load must be used for at least 300 of its 700 instances after the second burst. In the reference model each of the four loads must drop exactly its last training and still be stale when the fifth drops, a fresh training of the other load must land while the fifth is stale, at least one confident, counted pick of the fifth must meet its stale entry in S3 and not be eligible, no stale pick may be released, and the fifth must be released at least 300 times after its first fresh training lands.
     - 4 stopped loads ending with a drop, 1 drop of the fifth load, 1 fresh landing of the other load while the fifth is stale, 1 confident pick on the stale entry, 300 releases afterwards
   * - ``test-top_value_stale_stall``
     - A program that the test builds itself: a stride load warms up in its window (counted when it runs alone), drops its last training in a burst laid out as in ``top_value_stale_drop``, and then stops while an anchor stride load runs alone for 2,000 passes. Writebacks stop for 3,000 cycles from every multiple of 9,000 cycles, which holds commit at the anchor's used values in the middle of its phase. The stride load then runs again for 800 passes. No committed load may use a wrong value, no value flush may be taken, no released value may fail validation, commit must stop for at least 2,000 cycles, and the stride load must be used for at least 100 instances before the burst and 300 after the stall. In the reference model the stride load must drop a training, its entry must be stale from the start to the end of a commit stall of at least 2,000 cycles, at least one confident, counted pick of it must meet the stale entry in S3 after that stall and not be eligible, and it must be released at least 100 times before its drop and 300 times after its first fresh training lands.
     - 1 drop, 1 commit stall of 2,000 cycles with the entry stale, 1 confident pick on the stale entry after it
   * - ``test-top_value_pause``
     - Program ``stride_one`` at full fetch. ``CTRL.VP_EN`` is cleared over APB eight times, about 1,300 loads apart, and set again after 2 or 3 cycles (2 cycles is the shortest pause that two back-to-back writes give). Each pause starts when an eligible pick at full confidence is in S4 or S5. ``STATUS.VP_SWEEP`` must read clear before every pause. After every pause in which a committed load read its record while ``VP_EN`` was clear, it must read set within four reads after the write that sets ``VP_EN`` and clear again within 272 cycles of that write, and in the reference model nothing may be released from the third cycle after the discard until the sweep ends. No used value may be wrong. The load must be used for at least half of its instances before the first pause and after every sweep, each time counted from 500 instances after the sweep ended.
     - 3 pauses with a discarded training, 3 of them with a confident pick held in S4 or S5
   * - ``test-top_value_idle_resweep``
     - Program ``stride_one`` at full fetch. Three times, after 1,500, 5,000 and 8,500 committed loads, ``CTRL.VP_EN`` is cleared over APB and fetch is held from the cycle the write completes. The loads already fetched commit with ``VP_EN`` clear, so their trainings are discarded. ``STATUS`` is then read every 8 cycles until ``CLK_VP`` and every sweep bit read clear, within 2,000 cycles, and ``VP_EN`` is set with fetch still held, so that nothing but the discarded trainings asks for the value predictor's clock. If that write completes in cycle *t*, the first ``STATUS`` capture in cycle *t* + 3 or later must show ``VP_SWEEP`` set, ``VP_SWEEP`` must read clear again within 272 cycles of the write, every read with ``VP_SWEEP`` set must show ``CLK_VP`` set, the sweep must be seen for at least 248 cycles, and ``CLK_VP`` must read clear within 16 cycles after ``VP_SWEEP`` falls. Fetch then resumes. At least one load must commit between the clearing write and the quiet read. No used value may be wrong, and the load must be used for at least half of its instances before the first round and after each sweep, counted from 500 instances after fetch resumed. In the reference model a resweep must be due when ``VP_EN`` is set, the model's sweep must run its 256 cycles while fetch is held and no lookup may be made after the quiet read.
     - 3 rounds with a discarded training and every clock group stopped before ``VP_EN`` is set
   * - ``test-top_value_pick``
     - A program that the test builds itself: a one-block loop at full fetch, 6,000 iterations, with two loads of random narrow values at offsets 0 and 2 that never become confident, ahead of a next-pointer load at offset 4 that walks a list in steps of 56 bytes. After 500 instances of the pointer load, at least 90% of its committed instances must use a prediction, which needs the confident load to be picked ahead of loads at lower offsets. The learning loads must never be used, and no used value may be wrong. The used share is printed every 4,000 cycles, and in lockstep the model counts the blocks that pick the pointer load at full confidence beside the first learning load.
     - 1 pointer load instance after the warm-up
   * - ``test-top_value_rename_early``
     - Program ``stride`` (30,000 instructions) at full fetch. Half of the loads are renamed 1 to 6 cycles after their block's transfer as well as at the usual time, 8 to 12 cycles after it. The reference model's release cycle of each load tells the loads renamed before and after their release apart. The port model must accept a miss before the release followed by a hit, and hold every later answer to that hit. An answer may change only with a release of the load between the two requests.
     - 1 load renamed before and after its release, 1 of them answered differently
   * - ``test-top_value_index``
     - A program that the test builds itself: seven windows in a ring at full fetch, 3,000 iterations, with eight loads that cycle through two or three narrow values with no common stride. Under the index of :doc:`units/vp` (Pattern table), four of them share entries in pairs, and each shared entry is trained towards two different slots. A1 and B1 lie in windows of different set and tag with the same fold, and A2 and B2 lie at offsets 6 and 3 in windows whose folds differ by ``0x5e``. The four control loads share no entry, because E1 and E2 lie in one window and the folds of U and T differ by ``0x04``. A shared entry never names a slot, so the colliding loads must never be used, and each control load must be used for at least half of its instances from its 500th on. No used value may be wrong. In lockstep the run follows every pattern table update by the specified index. Each colliding load must meet another load on at least 500 updates, no control load may meet one, no colliding load may be released and no training may be dropped by a full queue. The figures are printed every 10,000 cycles.
     - 500 meetings of each colliding load
   * - ``test-top_value_dr7``
     - Program ``breaks``, a loop of two blocks whose first block ends with a load and whose second block starts with one. Replays are delayed by up to 150 cycles, redirects are sent at a mispredicted load in the cycle of its writeback, and younger blocks are redirected while a replay is pending.
     - 5 replays, 1 after a mid-block commit, 1 after the block's last commit, 3 redirect and writeback meetings, 3 redirects past a pending replay
   * - ``test-top_value_tracker_full``
     - Two constant-stride loads in every block, rename requests 8 to 12 cycles after the transfer, and writebacks stopped for 300 cycles in every 4,000. At most 64 predictions may wait for their writeback.
     - 64 predictions outstanding
   * - ``test-top_value_squash``
     - A writeback sent in the cycle of the redirect that squashes its load. ``VP_CORRECT`` must not count it.
     - 5 such writebacks with a matching value
   * - ``test-top_apb``
     - ID, CTRL reset value, read back, byte strobe, PSLVERR on an unmapped address and on a write to ID.
     - 9 accesses
   * - ``test-top_ignored``
     - Backend and predecode redirects for indexes that are not in flight, including squashed and retired ones.
     - 20 sent and confirmed by the model
   * - ``test-top_redirect_race``
     - Program ``mixed`` with value prediction disabled, so that no value flush request holds a retire and the port model knows the cycle of every retire from the commits. The harness sends backend and predecode requests, at random, for a block that retires in the request cycle, that retires in the next cycle, or whose last instruction commits in the request cycle, and for a block that an older backend redirect or predecode correction applied in the request cycle squashes. Each request names an entry that is in flight when it is sent and no longer valid or retiring when it is applied, so it must be ignored. No block may start at its target in the four cycles after it, a request for a squashed block may raise no fetch flush in the next cycle, ``REDIRECT_IGNORED`` must count at least every such request and equal the port model's count, and the reference model must agree in lockstep.
     - 100 blocks retiring in the request cycle, 100 in the next, 100 committing their last instruction in the request cycle, 100 squashed by a backend redirect, 20 by a predecode correction
   * - ``test-top_redirect_waiting``
     - Programs ``mixed`` and ``stride`` (25,000 instructions each) with fetch ready in 70% of the cycles. The harness reads the outputs of each cycle before it chooses the inputs. When they show the S3 override flush of an on-path block with nothing predecoded, resolved or committed, it sends in half of the cases a backend redirect at a random instruction of that block, taken or not as the trace has it. When the on-path block that waited on the port in the cycle before is still there without a flush, it holds ``fetch_ready_i`` low and redirects that block in three cases of ten, at its first instruction in one redirect of four and otherwise at a random instruction of its range. No such redirect is sent while a replay is pending or a mismatching writeback is less than two cycles old. The port model must apply every such redirect to the block on the port, the redirect latency without the cycles in which the redirected block waits must be at most two cycles, and the reference model runs in lockstep. Four faults of the port model, each applied to a copy outside the project, failed this test: a not-taken block ending before the window end always reported, the port expected to move to the next index after a redirect of the waiting block, the redirected block dropped when it is transferred in the flush cycle, and the waiting cycles not added to the bound.
     - 200 redirects meeting the override of their block, 200 redirects of a waiting block, 200 not-taken blocks ending before the window end transferred, 200 transfers kept in a flush cycle
   * - ``test-top_predictors_off``
     - Every predictor disabled, so every block is next-line and every SRAM read counter stays at zero, and a writeback with a random tag every 13 cycles, which must raise no request and count nothing.
     - 100 stray writebacks, 20 blocks with a non-CFI at offset 15, 20 blocks that start inside one
   * - ``test-top_random_1`` to ``test-top_random_4``
     - Program ``random`` on seeds 61 to 64, each with its own random core (fetch and commit stalls, redirect rate, predecode forced into backend redirects, writeback, rename and replay latencies, writebacks that meet their squash), two resets under traffic with random inputs during reset and every input port but commit active in the first cycle after each reset and after power-on, and random APB traffic. Every port rule and counter check applies, and the run must finish the trace.
     - each: 50,000 cycles, 2 resets, 3 first cycles, 200 APB accesses, 100 wrong-path blocks, 500 backend redirects, 100 redirects at correct instructions, 100 predecode corrections, 1 replay, 500 fetch-stall and 1,000 commit-stall cycles, 500 writebacks

The four random tests run at least 200,000 cycles together. A run that contains resets does not compare its counters, because their values restart with each reset.

A wrong value is forgiven for 64 instances after a change of a load's pattern, because 48 blocks in the FTQ and 16 operations in the training queue can still hold instances predicted before the change was trained. The coverage floor of one half in the value tests is the tests' own choice. The requirements set no coverage figure, and with the confidence rule of the value predictor chapter a load needs 43 correct trainings on average to reach full confidence, so a load that the predictor can follow passes with a wide margin. A test that measures a branch counts a dynamic instance once however often it was fetched again, and it tells a wrong direction from a taken branch sent to a wrong target.

Measurements
------------

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Figure
     - Limit
     - Measured by
   * - Committed fetch blocks per unstalled cycle on the synthetic loop and on ``ubtb_loop``, each
     - at least 0.95
     - ``test-top_zero_bubble``
   * - Cycles from a backend redirect to the corrected block on the fetch port
     - at most 2
     - ``test-top_redirect_latency`` (and the port model in every test)
   * - Correct used value predictions over the workload set
     - at least 99.5%
     - ``test-top_value_accuracy``
   * - ``SRAM_RD_TOTAL`` per 1,000 committed instructions, gating on over off, over the workload set
     - at most 50%
     - ``test-top_power_reads``
   * - Conditional mispredictions per 1,000 instructions, rise with gating on, over the workload set
     - at most 1%
     - ``test-top_power_mispredict``
   * - Value coverage per program, per-program read ratio and misprediction rise, dropped updates per 1,000 blocks
     - reported
     - the three workload tests

Each target has its own test, so a target that is met keeps failing CI when it regresses, whatever the state of the other targets. The rise in conditional mispredictions is relative to the ungated run. Conditional mispredictions are counted by the harness (backend redirects at a mispredicted conditional branch), not read from ``MISPREDICT_COND``. A blocks-per-cycle window starts after 4,000 cycles and counts a cycle as unstalled when ``fetch_ready_i`` is high and fewer than 47 blocks are in flight.

Formal proofs
-------------

``make formal`` proves the properties below with SymbiYosys, reading the design through the ``read_slang`` front end of Yosys. It prints one line per proof with its status and run time, and ends with ``N passed, N failed``. Only a proof that SymbiYosys ends with ``PASS`` counts as passed, and every script first checks that its design still holds at least one assertion, or one cover point for a cover run, so that a renamed property cannot leave an empty proof that passes. A counterexample, an undecided or aborted run, a missing status and a run stopped by a time limit (``FORMAL_LIMIT``, 900 s of processor time for each process of a proof, and ``FORMAL_WALL``, 3,600 s on the clock) all count as failed, and ``make formal`` then exits non-zero. You can run one proof with ``make formal-<name>`` and find its log in ``build/formal/<name>/``.

.. code-block:: sh

   make formal
   make formal-vpv

The properties are written once, in checker modules under ``rtl/sva/`` that are bound into their unit by ports and internal signals. Each property is a single clocked expression (the ``SBP_PROP`` macro), because the Yosys front end reads no sequence operators, so the proof and the simulation check the same text. A checker is compiled with ``+define+SBP_ASSERT_ON`` into every build from ``rtl/sbp.f``, so the top-level tests check every property at full size in every cycle, and with ``+define+SBP_FORMAL`` into the proofs. The checkers also state what they need from the neighbouring blocks as rules (the ``SBP_RULE`` macro). A proof assumes its rules, and simulation asserts them, so a test fails when the harness or a neighbouring block breaks one.

Each proof instantiates the unit in a harness under ``dv/formal/`` that leaves every input free and starts in reset. The units take their size as a parameter whose default is the package value, and the proofs use small sizes.

.. list-table::
   :header-rows: 1
   :widths: 12 18 40 30

   * - Proof
     - Unit and size
     - Properties
     - Rules assumed
   * - ``ftq``
     - ``sbp_ftq``, 4 entries
     - The scoreboard keeps the allocated entries with the oldest at its own head. Every allocation appends after the youngest entry into a free slot, every retire takes the oldest entry, a cut names a live entry, no entry both retires and is squashed in one cycle, and the FTQ's valid bits equal the scoreboard. An entry therefore leaves exactly once, by retiring in order or by a squash.
     - An override comes with an S3 write. S3, commit lanes and redirects name entries that are in flight or in range, as the interface chapter requires.
   * - ``vpv``
     - ``sbp_vpv``, 4 entries
     - A release is inserted exactly when it is valid, not squashed by the redirect of its cycle and a slot is free, into one slot that holds no live prediction and that the other lane does not take. The tracker's valid bits equal the scoreboard. A writeback is validated exactly when its prediction is live, with the right verdict. ``perf_correct_o`` counts exactly the matches that no redirect squashes, and ``vflush_valid_o`` is raised exactly when a mismatch of the previous cycle survives, naming the oldest mismatch of that cycle with its value. Every prediction therefore completes, is flushed, is squashed or leaves with its retired entry exactly once.
     - Writeback ports carry different tags, each held by the tracker. No writeback follows the redirect that squashes its load. A release never names a load that is already held, and the two lanes name different loads.
   * - ``bank_port``
     - ``sbp_bank_port``, 4 rows of 4 bits
     - The update engine is never granted a bank in a lookup cycle, and the macro then reads the lookup's row and writes nothing. A grant happens exactly when a request meets a bank that neither a lookup nor the sweep holds, and the macro then carries the request's row and direction.
     - No lookup during a sweep, and sweep writes only during a sweep.
   * - ``vp_landing``
     - The value store's landing functions, full size
     - One entry per load (tag and offset) across the narrow and wide ways of a row is kept by every landing.
     - The row satisfies the invariant before the landing.
   * - ``upd_once``
     - ``sbp_upd``, queue of 2
     - A record with work for a lane is either queued or counted in ``perf_drop_o``, never both, and neither happens without such a record. A shadow of the queue marks, for each lane and slot, the operations that a queued record still owes. A lane applies only an owed operation, and only the oldest one it owes, and the queue frees a slot only when it owes nothing. Every queued operation is therefore applied exactly once, in order, before its slot is reused. The queue's lane pointers, slot count and pending bits are checked against the shadow as well.
     - None. Every input is free, including the grants and read data of every bank.
   * - ``upd_wait``
     - ``sbp_upd``, queue of 2, 2 buffer rows per lane
     - In a quiet cycle (no record, no sweep and no bank request left without a grant), a lane waits at most 10 cycles on its current operation before it applies it, and the BTB lane at most 11 (``LaneWait_A``).
     - None.
   * - ``upd_drain``
     - ``sbp_upd``, queue of 2, 2 buffer rows per lane
     - After 12 *D* + 2 quiet cycles in a row the queue is empty (``UpdDrained_A``), and a buffer row reads or waits only while its lane has a queued operation or an ageing pass (``RowsFillForWork_A``), and ``busy_o`` is set while any buffer row reads, waits or writes back (``RowsNeedWork_A``). The helper properties that make these inductive are proved with them: the queue's lane pointers and pending bits, the time each lane has spent in the quiet run, the slots drained one a cycle once no lane has work, and the keys of the reading rows. The properties of ``upd_once`` are proved again here.
     - ``LaneWait_A``, proved by ``upd_wait``.
   * - ``upd_rows_cover``
     - ``sbp_upd``, queue of 2, 2 buffer rows per lane
     - Reaches a full queue with every buffer row valid (``UpdFullRows_C``).
     - None.
   * - ``upd_drain_cover``
     - ``sbp_upd``, queue of 2, 2 buffer rows per lane
     - Reaches the end of a quiet run of 12 *D* + 2 cycles that starts with a full queue and every buffer row valid (``UpdFullDrain_C``).
     - None.

The ``abc pdr`` proofs are unbounded. ``upd_wait`` and ``upd_drain`` are k-induction proofs by ``smtbmc`` with yices, which are unbounded as well. The base case checks every trace from reset up to the depth, and the induction step shows that the properties, once they have held for that many cycles in a row from any state, hold in the next. ``upd_wait`` needs 9 cycles and ``upd_drain`` 2. The two cover runs are bounded searches by ``smtbmc`` with yices, and a cover passes when it is reached. The table gives the engine, the size of each model as SymbiYosys hands it to the engine (an AIG for ``abc``, Yosys cells for ``smtbmc``) and the processor time of each proof in one run of ``make formal`` on a machine shared with other jobs. That run ended with ``9 passed, 0 failed`` after 1,291 s of processor time.

.. list-table::
   :header-rows: 1
   :widths: 18 26 34 16

   * - Proof
     - Engine
     - Model
     - Processor time
   * - ``vpv``
     - ``abc pdr``, unbounded
     - 835 flops, 20,056 AND gates
     - 145 s
   * - ``vp_landing``
     - ``abc pdr``, unbounded
     - 3 flops, 19,877 AND gates
     - 8 s
   * - ``ftq``
     - ``abc pdr``, unbounded
     - 177 flops, 9,880 AND gates
     - 5 s
   * - ``bank_port``
     - ``abc pdr``, unbounded
     - 5 flops, 53 AND gates
     - under 1 s
   * - ``upd_once``
     - ``abc pdr``, unbounded
     - 6,556 flops, 195,341 AND gates
     - 156 s
   * - ``upd_wait``
     - k-induction, depth 10
     - 1,015 state bits, 27,773 cells
     - 257 s
   * - ``upd_drain``
     - k-induction, depth 4
     - 1,256 state bits, 32,507 cells
     - 86 s
   * - ``upd_rows_cover``
     - cover, depth 12
     - 4,066 state bits, 59,269 cells
     - 181 s
   * - ``upd_drain_cover``
     - cover, step 37 only
     - 4,072 state bits, 59,429 cells
     - 453 s

``FORMAL_LIMIT`` bounds the processor time of each process of a proof, and ``FORMAL_WALL`` (3,600 s) its time on the clock, so that a loaded machine does not fail a proof that would close.

The value store proof is stated over the landing functions of the value predictor package rather than over ``sbp_vp_store``. For any row that holds at most one entry per load, any training or reset operation, any LFSR state and any pattern table entry, the row that ``vp_apply`` returns again holds at most one entry per load. The same holds for a pair landed in one cycle. The store pairs two trainings of one set when the head stays in its kind of way and either the second does too in another way, or the second, a different load, wants the wide way and loses it (to the head, which has just taken it, or to a kept resident). The written row is the head's result with the second's way taken from the second's result, and for a losing second its aged wide way or the keep field that the head's new wide entry has after one ageing step. This is how the store lands them, and every other row the store writes is a fetched row, a sweep row of invalid ways or a buffered copy, so by induction over the writes the invariant holds for every row. The pairing condition and the merge are the package functions ``vp_pair_lands`` and ``vp_pair_row``, which the store and the proof harness both call, so the proof covers the store's own pairing logic. Only the store's use of their results (which row it writes, and when) is outside the proof. In simulation, ``ValueEntryUnique_A`` in the top-level checks checks every row the store writes, whatever its source.

The tracker and FTQ checkers read a few internal signals of their unit (the insert lanes and slots of the tracker, and the allocate, cut and retire decisions of the FTQ). The tracker's insert decisions are checked against the ports, but the FTQ's decisions are taken as the events that the scoreboard follows, so the FTQ proof shows that those decisions are consistent with the valid bits and the order of the queue, not that every redirect arrives as the port rules require. The port model checks the latter in the top-level tests.

Each proof was shown to fail on a deliberate fault. These are test bugs applied to a copy of the repository outside it, never to the design. Each run of an ``abc pdr`` proof ended with ``FAIL`` and a counterexample. ``upd_drain`` and ``upd_wait`` ended with a failed induction step on the property named (status ``ERROR``), and the same harness as a bounded check (``mode bmc``, to depths 10 and 16) then ended with ``FAIL`` and a counterexample at steps 8 and 14. The cover runs were not run on a fault.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Proof
     - Deliberate test bug in the copy
     - Failing property
   * - ``ftq``
     - A cut sets the tail to the cut entry instead of the entry after it.
     - ``FtqAllocAppends_A``
   * - ``vpv``
     - The flush request picks the youngest mismatch of the cycle.
     - ``TrackerFlushOldest_A``
   * - ``vpv``
     - A retiring FTQ entry frees none of its predictions.
     - ``TrackerHoldsLive_A``
   * - ``vpv``
     - Release lane 1 always takes the lowest free slot, even when lane 0 inserts into it.
     - ``TrackerLanesApart_A``
   * - ``bank_port``
     - A request is granted during a lookup.
     - ``BankGrantAccess_A``, ``BankGrantWhenFree_A``
   * - ``vp_landing``
     - A narrow landing of a wide entry leaves the wide copy valid.
     - ``LandingUnique_A``
   * - ``upd_once``
     - The queue frees its head slot while the bimodal lane still owes that slot's operation.
     - ``UpdFreeApplied_A``
   * - ``upd_drain``
     - The queue frees a slot only when every slot is taken.
     - ``IdleDrain_A``
   * - ``upd_wait``
     - A granted read leaves its buffer row reading, so that only a lookup read installs it.
     - ``LaneWait_A`` (lane 6)

The update engine proofs run on the whole of ``sbp_upd`` with all thirteen lanes and the queue at two slots. ``upd_once`` has the write-back buffers at full size (four rows), and ``upd_wait``, ``upd_drain`` and the two cover runs have two rows per lane, set through the harness parameter ``BufferRows``. Constants that the design leaves undefined are taken as free values (``setundef -anyseq``), which can only add behaviour. ``UpdApplyOwed_A`` and ``UpdApplyOldest_A`` read the lane slots of the queue, and ``UpdFreeApplied_A`` its retire decision, so ``upd_once`` shows that the queue's own bookkeeping keeps every operation until it is applied. An operation counts as applied when its lane's buffer takes the new row, not when the row reaches the macro. In the copy with the ``upd_once`` fault, the unit testbench at queue depth 2 (seed 1) also stopped on ``UpdFreeApplied_A``.

``upd_wait`` and ``upd_drain`` replace the contents of the buffer rows and the results of the apply functions with free values (the Yosys ``abstract`` command). An apply can then leave its row dirty or clean, a BTB apply can queue a far-target write on either bank, and an allocation can succeed or fail, in any cycle. This only adds behaviour, so both proofs hold for the design, but they say nothing about the contents that are written, which the unit testbench checks. Both are closed by k-induction with ``smtbmc`` and yices. On the shared machine, ``abc pdr`` with the abstraction had not closed the drain property after 12 minutes on the clock, nor the row property after 15 minutes.

The drain bound is proved in two steps. ``upd_wait`` proves the wait of each lane on its current operation, which needs an induction over 9 cycles. ``upd_drain`` assumes these waits and counts, for each lane over the current quiet run, the operations it has applied and the quiet cycles it has waited on its current operation. A lane has at most *D* operations, so it has none left once the run has lasted 12 *D* quiet cycles, and the slots then drain one a cycle, so the queue is empty after 13 *D* quiet cycles, which equals the bound of 12 *D* + 2 for *D* = 2. For a deeper queue this counting gives more than the bound of the update engine chapter, so the bound is proved for *D* = 2 only. Each of these counts is a property of the checker, and all of them hold together by induction over 2 cycles.

The two cover runs have no abstraction, so their traces are ones the design can run. ``upd_rows_cover`` finds the queue full with all 26 buffer rows valid at step 11 from reset, the earliest step, and ``upd_drain_cover`` finds a quiet run of 26 cycles that starts in such a state and ends at step 37. These states are in reach of the harness, and ``upd_drain``, being unbounded, covers every drain from them, with or without dirty rows and queued far-target writes.

The proofs leave these cases out:

* Queue depths above 2 and four buffer rows. The update engine chapter argues that the number of rows does not change the lane waits, and the unit testbench checks the waits at four rows and queue depths 16, 4 and 2, but no proof covers them.
* What is written to the rows and the macros, because of the abstraction.
* The time after the queue empties. Far-target writes still queued, usefulness ageing and dirty rows are not bounded.
* Why ``RowsNeedWork_A`` holds. It follows from the row term of ``busy_o``, so its proof guards that term. The ageing case that needs the term is reached in simulation by the agemark phase of ``unit_upd``.
* ``TageLanes`` below 8, which is simulated at 4 by ``make test-unit_upd_depths`` but not proved.

The checkers of these proofs are compiled into the update engine's unit testbench and into every top-level build, so ``make test-unit_upd`` and ``make test-unit_upd_depths`` check every property on their random phases at queue depths 16, 4 and 2, at two buffer rows with depths 2 and 4, and with four tagged lanes. The drain check fires only when a quiet run reaches the bound, which the idle phases of the unit testbench do and a fetching top-level test rarely does.

Results
-------

The run of ``make test`` within the CI run of commit ``754d87f`` (the lockstep comparison on, except for the five target tests, which judge the design alone) passed all 74 tests: the unit tests, the storage count, the workload purpose check, the harness self-test, the 53 top-level tests and their three lockstep twins. Every lockstep run finished with no difference, and ``dv/known_failures.txt`` lists no test. The figures of the targets, each from its own test, are given in the README's table of measured results, and every figure that the five target tests print, per program and over the whole set, is the same as in the CI run of ``98f00b6``.

Coverage
--------

``make coverage`` runs every test of ``make test`` on simulators built with Verilator's ``--coverage-line``, merges the data of every run with ``verilator_coverage`` and checks it with ``dv/coverage/report.py``. Each coverage simulator is built into its own folder, named as the normal one with a ``_cov`` suffix, and each run writes ``build/infra/coverage/data/<test>.dat``, or ``<test>.<run>.dat`` for a test of several runs. You can also run ``make test COVERAGE=1``, which prints the usual ``N passed, N failed`` line, and then ``make coverage-report``, which checks the data of that run without running the tests again.

Only the files of ``rtl/sbp.f`` are counted. Verilator's ``--coverage-line`` produces two kinds of point, and the report gives one figure for each:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - Points counted
   * - Line
     - Points of type ``line``: one for each straight run of statements in a procedural block, including each ``case`` item and each ``else if`` arm. A continuous assignment carries no line point.
   * - Branch
     - Points of type ``branch``: the two arms of every ``if`` (the ``if`` arm and the ``else`` arm, which is counted even when the source has no ``else``) and the two arms of every ``?:`` conditional (``cond_then`` and ``cond_else``), including those in continuous assignments.

A point is identified by its file, line, column and arm, and its count is summed over every instance and every run, so a point is reached when any instance reaches it in any test. The check fails when a test that simulates RTL left no data, when the merged data cannot be read or holds no point of a shipped file, when either figure over the whole design is below 90%, or when a cover point of the test plan is below its least count or cannot be found in its test's log. A point read from a cover line must reach the least count that the line prints, and a point read with a pattern must be at least one. A unit below 90% is marked in the report and fails the check. The report ends with ``N passed, N failed`` over these checks: data from every test, the files that hold points, the two whole-design figures, the figures of every unit and one check for each cover point.

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its reason. The first row leaves out the ```ifdef SBP_ASSERT_ON`` blocks of every RTL file: the assertions, the state that only they read, and the whole of ``sbp_top_sva``. The next three leave out the elaboration-only constant functions of ``sbp_hist`` by line range, so they must follow any edit above them. The last rows, with the region ``no points``, name the files that hold no coverage point at all: the packages, two property checkers without a procedural statement and ``sbp_top_sva``. The check fails when another shipped file has no point, so a file that drops out of the coverage data cannot pass unseen, and it fails when a file listed there has points. No unit is left out whole.

The cover points are listed in ``dv/coverage/cover_points.tsv``, with the test that must reach each one. Most are read from the line ``<test>: cover <point> = <count> (at least <n>)`` that the harness prints for every cover point of its test. The cover points of ``test-harness_selftest``, ``test-top_tage_useful``, ``test-top_ras_edges`` and ``test-top_sweep`` are printed in other forms and are read with a pattern. A cover line that the list does not name is reported as well and must also be reached. The value tests ``top_value_wide_swap``, ``top_value_wide_pair``, ``top_value_mark_burst``, ``top_value_stale_drop``, ``top_value_stale_stall``, ``top_value_pause``, ``top_value_idle_resweep``, ``top_value_pick``, ``top_value_index`` and ``top_value_wide_age``, and ``top_btb_sweep_hints``, print no cover lines, and each checks the minimum counts of its own cover points in the test itself.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Output under ``build/infra/coverage/``
     - Content
   * - ``merged.dat``
     - The data of every run, merged by ``verilator_coverage --write``
   * - ``annotated/``
     - Every source file annotated by ``verilator_coverage --annotate --annotate-points``, with the count of each point
   * - ``gaps.txt``
     - Every line and branch point of the shipped RTL that no test reached, by unit and file

CI runs the tests once, with coverage on, and uses their results for both the test and the coverage step. A coverage run costs more than a plain one but much less than two runs: on commit ``b094e32`` the coverage harness took 11.1 minutes of CPU time to build against 6.6 without coverage, and ``test-top_override`` took 26.0 s of CPU time against 19.9 s. Both were measured on a shared machine while other jobs ran.

The figures below were measured by ``make coverage-report`` after the test step of one ``bash .ci/run`` on a clean clone of commit ``754d87f``, in which every test passed and every cover point was reached. The check passed (``112 passed, 0 failed``), including the check that every unit reaches 90% of its line and branch points. The three constant functions of ``sbp_hist`` that run only during elaboration (``out_position``, ``out_positions`` and ``fold_mask``) are excluded by line range in ``dv/coverage/exclusions.tsv``, so the ranges must follow any edit above them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Line points reached
     - Branch points reached
   * - ``sbp_bank_port``
     - 2 of 2 (100%)
     - 2 of 2 (100%)
   * - ``sbp_btb``
     - 17 of 17 (100%)
     - 30 of 30 (100%)
   * - ``sbp_clock_gate``
     - 1 of 1 (100%)
     - 2 of 2 (100%)
   * - ``sbp_ftq``, ``sbp_ftq_redirect``, ``sbp_ftq_retire``
     - 54 of 54 (100%)
     - 122 of 122 (100%)
   * - ``sbp_hist``
     - 26 of 26 (100%)
     - 28 of 28 (100%)
   * - ``sbp_ittage``
     - 11 of 11 (100%)
     - 24 of 24 (100%)
   * - ``sbp_pipe``
     - 25 of 25 (100%)
     - 38 of 38 (100%)
   * - ``sbp_pwr``, ``sbp_pwr_filter``
     - 36 of 36 (100%)
     - 34 of 34 (100%)
   * - ``sbp_ras``
     - 12 of 12 (100%)
     - 30 of 30 (100%)
   * - ``sbp_reset_sync``
     - 2 of 2 (100%)
     - 4 of 4 (100%)
   * - ``sbp_rf_1r1w``, ``sbp_sram_sp``
     - 2 of 2 (100%)
     - 8 of 8 (100%)
   * - ``sbp_tage``
     - 22 of 22 (100%)
     - 38 of 38 (100%)
   * - ``sbp_top``
     - 11 of 11 (100%)
     - 2 of 2 (100%)
   * - ``sbp_ubtb``, ``sbp_ubtb_hints``
     - 29 of 30 (96.7%)
     - 33 of 34 (97.1%)
   * - ``sbp_upd`` and its submodules
     - 135 of 135 (100%)
     - 129 of 130 (99.2%)
   * - ``sbp_vp`` and its submodules
     - 156 of 156 (100%)
     - 200 of 200 (100%)
   * - ``sbp_vpv``
     - 56 of 56 (100%)
     - 39 of 40 (97.5%)
   * - Whole design
     - 597 of 598 (99.8%)
     - 763 of 766 (99.6%)

Every point not reached is listed below, from ``build/infra/coverage/gaps.txt``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Points not reached
   * - ``sbp_ubtb``
     - The ``else if (taken)`` arm of ``end_of`` (lines 125 to 127), a taken 4-byte CFI that ends before the last halfword.
   * - ``sbp_upd``
     - The ``else`` at line 142 of ``rtl/sva/sbp_upd_drain_props.sv``, a checker compiled for simulation and proofs only, outside an ``ifdef SBP_ASSERT_ON`` block.
   * - ``sbp_vpv``
     - The ``if`` at line 224 of ``rtl/sva/sbp_vpv_props.sv``, a checker compiled for simulation and proofs only, outside an ``ifdef SBP_ASSERT_ON`` block.

Continuous integration
----------------------

``bash .ci/run`` installs the Debian packages that the workloads need, checks that the other tools are on the path, and then runs each step below even when an earlier one failed. It prints the time of every step and ends with one ``N passed, N failed`` line over all of them. Lint and elab count as one check each, and every other step adds the counts of its own summary line. A step that prints no summary counts as one failure.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Step
     - Command
     - Checks
   * - lint
     - ``make lint``
     - Verilator, slang and Verible over the RTL
   * - elab
     - ``make elab``
     - The Yosys netlist checks
   * - test
     - ``make test COVERAGE=1``
     - Every unit and top-level test, on coverage simulators
   * - coverage
     - ``make coverage-report``
     - The line and branch figures and every cover point, from the test step's data
   * - formal
     - ``make formal``
     - The formal proofs
   * - mutants
     - ``make mutants``
     - Every mutant of ``dv/mutants/mutants.tsv`` and ``dv/mutants/reported.tsv`` killed, proved equivalent or listed as known

The tests, the proofs and the mutants each run one job per core, with the longest started first so that none is left running alone at the end (``TEST_FIRST`` in the Makefile, ``FORMAL_FIRST`` in ``dv/formal/formal.mk`` and ``MUTANT_SLOW_TESTS`` in ``dv/mutants/tests.mk``). Each mutant runs only the test named in its row, the test added for it or its equivalence proof. Most of these tests are unit testbenches, so such a mutant builds only that testbench from its copy of the RTL, and the three mutants of top-level tests (38, 49 and 51) build the whole harness in their copies. Where ccache is installed, which ``.ci/run`` does, Verilator compiles its C++ through it. Every simulator compiles each generated file by itself, and a mutant's copy is built with the coverage flags of the test step, so the copy compiles only the files that its changed line touches and takes the others from the test step's objects (see :doc:`mutants`). The harness is given its sources and include paths relative to its object folder, so that the compile commands of a copy match those of the project. ``top_power_reads_ref`` repeats the scenario of ``top_power_reads`` in lockstep with the reference model on the first 40,000 instructions of each trace, because the target itself is judged by ``top_power_reads`` on the whole traces.

One run of ``bash .ci/run`` on a clean clone of commit ``754d87f`` with an empty HOME, on two cores (``taskset -c 0,1``) of an 8-core machine that ran a layout of four threads on the other six, took 3,202 s (53.4 minutes) and ended with ``240 passed, 0 failed``. The steps took 24 s (lint), 25 s (elab), 1,439 s (test, 74 passed, including the traces and the coverage harness build), 1 s (coverage, 112 passed), 355 s (formal, 9 passed) and 1,354 s (mutants, 43 passed, with the waived mutant 30 reported as known). The CI run of ``98f00b6`` took 3,202 s as well and ended with ``237 passed, 0 failed``. The later commits change only documents, except one that moves the instruction writer of three generated value programs into one function, after which those three tests compare the same cycles in lockstep.

The build rules above were measured on commit ``88a9634``, with two clean-clone runs of ``bash .ci/run`` with an empty HOME on cores 0 and 1, beside layouts and netlist builds of other jobs on the other six cores (load average 7 to 13). Both ended with ``240 passed, 0 failed``, and every mutant was killed by the same test or proved equivalent in both runs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - ``88a9634`` as committed
     - With the build rules above
   * - lint
     - 13 s
     - 14 s
   * - elab
     - 20 s
     - 19 s
   * - test (of which the coverage harness build)
     - 1,327 s (201 s)
     - 1,230 s (140 s)
   * - coverage
     - 3 s
     - 2 s
   * - formal
     - 305 s
     - 250 s
   * - mutants
     - 1,139 s
     - 862 s
   * - All steps
     - 2,807 s
     - 2,377 s

The formal step was not changed, so its difference is the load of the machine. The mutants of top-level tests 49 and 51 took 31 s and 21 s instead of 204 s and 217 s, and the unit mutants whose line changes few files took 5 s to 40 s. A mutant that changes the shared header or a package function is compiled in full, and with the coverage flags that takes longer than before (mutant 38 took 208 s against 204 s, mutants 24, 33, 35, 45 and 53 took 111 s to 133 s against 63 s to 97 s). CI still misses the half hour that the requirements aim at.

The run on a clean clone of commit ``03d31c1`` (with the stale bits of the value predictor, their two top-level tests, four more ``unit_vp`` scenarios, the property checkers in five unit testbenches and six more mutants) with an empty HOME on cores 0 and 1, beside a whole-design synthesis and gate-level builds on the other six cores, took 2,801 s (46.7 minutes) and ended with ``247 passed, 0 failed``. The steps took 17 s (lint), 21 s (elab), 1,339 s (test, 76 passed), 1 s (coverage, 112 passed), 277 s (formal, 9 passed) and 1,143 s (mutants, 48 passed, with the waived mutants 30 and 57 reported as known). That is over the 45 minutes aimed at for now.

The run on a clean clone of commit ``c37a941`` (with the BTB answer's read flag, ``top_btb_sweep_hints``, the ``sweep_hints`` scenario of ``unit_pipe``, the stronger sweep case of ``unit_btb`` and mutant 60) with an empty HOME on cores 0 and 1, beside a layout, the whole-design synthesis and two netlist builds on the other six cores, took 4,957 s (82.6 minutes) and ended with ``249 passed, 0 failed``. The steps took 22 s (lint), 45 s (elab), 2,103 s (test, 77 passed), 2 s (coverage, 112 passed), 419 s (formal, 9 passed) and 2,362 s (mutants, 49 passed, with the waived mutants 30 and 57 reported as known). The test step took 1.6 times and the mutant step 2.1 times as long as on ``03d31c1``. The added test and mutant account for part of that and the load of the other cores for the rest, but the run was not repeated on a quiet machine, so the two parts are not separated. It misses the 45 minutes aimed at for now and the half hour of the requirements.

The latest run, on a clean clone of commit ``de583c7`` (with ``top_value_idle_resweep`` and mutant 61 of the reported faults) with an empty HOME on cores 0 and 1 and no other job on the machine, took 4,612 s (76.9 minutes) and ended with ``251 passed, 0 failed``. The steps took 20 s (lint), 29 s (elab), 2,128 s (test, 78 passed), 2 s (coverage, 112 passed), 426 s (formal, 9 passed) and 2,007 s (mutants, 50 passed, with the waived mutants 30 and 57 reported as known). Mutant 61 took 274 s and the two mutants of ``top_random_1`` that are simulated (38 and 49) 475 s and 473 s of their 600 s limit. On a quiet machine the test step took as long as beside the layouts of the ``c37a941`` run, so the two cores themselves, not the load of the others, set the time. It misses the 45 minutes aimed at for now and the half hour of the requirements. The later commits change documents and share one check of the harness between ``top_value_pause`` and ``top_value_idle_resweep``, after which both passed with their make targets.

Known issues
------------

The outputs in the first cycle of the power-on reset are not checked. Verilator applies an asynchronous reset on its edge, and an internal synchronized reset that starts low from random state has no edge. The harness therefore clocks the design once in reset before the first cycle. Every clock gate is open while the synchronized reset is asserted, so that clock edge resets the flops behind the gates too.

``test-top_tage_useful`` reads the candidate rows when a victim record enters the update engine, not in the cycle its operation is applied a few cycles later, and it counts every one-step fall of usefulness in those rows outside an ageing pass, whichever branch's failed allocation caused it.

The per-program read ratio is reported but no longer checked, because the requirement applies to the whole set.

Before the stale bits, ``top_value_mark_burst`` checked that at least five holds started with an eligible pick of the held set in S4 or S5 and that used wrong values did not exceed the releases of loads whose hold another load's training ended. Holds no longer exist. The test now asks for at least five blocks with a confident, counted pick in S3 in the cycle after a drop of its set, none of them released, and it allows no wrong value at all. It finds 27 such blocks on its own seed, both against the reference model alone and in lockstep with the RTL of branch ``stale-rtl`` at commit ``7c38fce``, and 14 to 71 on seeds 1 to 10 against the model alone. The cases of the old check in S4 and S5 have no counterpart, because the stale bits are checked in S3 only.

``top_value_stale_drop`` and ``top_value_stale_stall`` reach their cases with no margin. On the RTL of ``7c38fce`` the first finds one confident pick on the fifth load's stale entry and one fresh landing of the other load while that entry is stale, and the second one confident pick on the stale entry after the stall, each against a minimum of one. Both pass on seeds 1 to 6 against the reference model alone. Both reach their cases through the harness's timing: commit takes the loads of a burst two at a time as rename answers them, and the load that must drop is offered second. A change of the core model's rename or commit rules can move the load first, where it is accepted, and the test then fails its own check of the drop rather than passing without it. On the RTL of commit ``88a9634``, which has the drop marks, ``top_value_stale_drop`` run with ``+no_ref`` fails its own checks: the fifth load uses one wrong value, whose validation fails in cycle 10,057, and one value flush follows in cycle 10,062. With the four marks held by loads that stopped, the fifth load's drop holds its set, and the other load's training can end that hold before the fifth load's own training lands. ``top_value_stale_stall`` passes its own checks on that RTL and cannot fail there, because the drop marks have no timer. A copy of the reference model that clears a set's stale bits 1,000 cycles after its last drop, run as the device in place of the RTL, fails it with one wrong used value, one value flush and its model checks. That copy is a deliberate test bug outside the project.

``top_value_wide_age`` reaches both the earlier of two narrow entries that turn wide losing the wide way and a takeover of a resident below full confidence by the fourth training, but it reads both from the reference model's state. The design is held to them only through the lockstep comparison of its releases and rename answers, and in that test the later entry of a pair always lands as the queue head, never beside one.

The unit testbenches were written alongside their RTL, so their models are not independent of the design. The top-level harness and the reference model were written from the documents alone and are the independent check. The micro-BTB testbench (``unit_ubtb``) and its model were written from the micro-BTB chapter and the unit's port list, and the unit's body was read only afterwards, to plant the faults that showed each check can fail.

``top_ret_no_stack`` counts blocks predicted taken to their own CFI in the reference model. A design that makes such a prediction fails the test through the lockstep comparison, not through that count.

The lockstep comparison sees the value predictor's pattern table index only where two loads train or read one entry, because an index that maps every load to other entries gives the same predictions until loads meet. ``top_value_index`` places its loads so that they meet, but it pins the index only on the entries of its own eight loads. Four faults of the index were applied to a copy of the RTL outside the project, and each failed the test both in lockstep and with ``+no_ref``. They were the offset term dropped, the weights of ``mul2`` and ``mul3`` swapped, ``set[9:8]`` left out of the fold, and the index that the table used before the fold. A fault that leaves the meetings of those eight loads as they are would pass its checks, and only the lockstep comparison of other tests where loads meet would catch it. ``top_random_1`` failed in lockstep on all four faults, and ``top_value_cycle3``, ``top_value_ring``, ``top_value_stride`` and ``top_value_pick`` passed on all four.
