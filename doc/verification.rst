Verification
============

The top-level testbench is a C++ harness on Verilator 5.052 that drives ``sbp_top`` as the core around it would. It follows a commit trace, so it always knows the correct path, and it feeds the block wrong-path fetches, predecode corrections, backend redirects, value replays, stalls and resets. A port-level reference model watches the same ports and reports every departure from the port rules of :doc:`interface`. Expected values come from the trace and the model, never from the design.

Running the tests
-----------------

Every test is a make target that builds the simulator once into ``build/harness/`` and runs it with a fixed seed, random initial state (``+verilator+rand+reset+2``, ``--x-initial unique``) and assertions on (``--assert +define+SBP_ASSERT_ON``).

.. code-block:: sh

   make test-top_zero_bubble
   make test-harness_selftest
   make traces test-top_workloads

A test prints its progress, the measurements of each program and a final ``PASSED`` or ``FAILED`` line. A design assertion stops the run and fails the test. You can pass ``+keep_going`` to the simulator to run past an assertion (the test still fails), ``+seed=N`` to change the seed and set ``SBP_VERBOSE=1`` to print every port transfer.

The harness
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Behaviour
   * - Fetch
     - Accepts blocks with a random ``fetch_ready_i``. A block whose start address continues the committed path is on the path, and the harness walks the trace through its predicted range. Every other block is a wrong-path block. A fetch flush drops the named block and every younger one, including a transfer in the same cycle.
   * - Predecode
     - Three to five cycles after a transfer, compares the block with the static code of the trace. It corrects a predicted CFI that is not a CFI, and an unpredicted jump, call or return before the predicted end. Addresses the trace never reached are plain 2-byte code.
   * - Backend
     - Resolves each on-path block after a random latency and redirects at its first mispredicted instruction. It adds redirects at correct instructions (same path) at a set rate.
   * - Rename and writeback
     - Asks for every load of an on-path block on the two lanes, sometimes twice, and uses a value only on a hit. Writebacks carry the trace value on the three ports after a random latency. Every value flush request is answered by a replay redirect at that load.
   * - Commit
     - Up to eight instructions and four lanes a cycle in program order, with random stalls. Nothing younger than a used prediction commits before the cycle after its flush request window or its replay.
   * - APB
     - A master with setup and access phases that allows one wait state.
   * - Reset
     - Reset in mid-traffic, random inputs during reset, and a redirect, commit, rename request, writeback and APB read in the first cycle after reset. The trace resumes at the first instruction not yet committed, which is also the boot address.
   * - Watchdog
     - A run fails when no instruction commits for 4,000 cycles.

The harness avoids three meetings whose outcome :doc:`interface` leaves open: a correction or redirect for a block in the cycle of that block's S3 override, a redirect at or after a load in the cycle of its mismatching writeback, and a redirect younger than a load with an outstanding value flush request.

What the model checks
---------------------

The port model is exact for these rules:

* indexes are transferred in order modulo 48, and an index is reused only after its block finished, with every older block finished first;
* the shape of every block (end offset, taken CFI, straddle) and the fall-through start of the block after a not-taken block;
* a fetch flush naming the redirected index plus one in the cycle after every accepted redirect, and an S3 override flush naming a transferred block, which is then sent again with the same start;
* the first block of the corrected path on the fetch port by cycle *t+2* with the redirect target as its start, except after a second redirect to the youngest entry of a full FTQ;
* backend-over-predecode priority when both arrive in one cycle;
* redirects for indexes that are not in flight are ignored, and the ``REDIRECT_IGNORED`` counter equals their number;
* a value flush request exactly one cycle after a mismatching writeback, naming the oldest mismatch and carrying the written-back value, and never after a matching writeback or for a load squashed in the writeback cycle;
* commits only for indexes in flight, in program order, packed from lane 0, and the ``COMMITTED`` counter equals the instructions the harness committed;
* with every predictor disabled by ``CTRL``, every block is a next-line block.

Predictions are not compared bit-exactly yet. The micro-BTB, BTB, bimodal, TAGE, ITTAGE, RAS and value predictor have no transaction-level model in the harness, so their predictions are judged only by their effect: mispredictions, flush requests and the measurements below. The retire order is seen only through index reuse, and the history invariant after a redirect only through the design's own assertion that compares the folded registers with a recomputation.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Target
     - What it checks
     - Cover point
   * - ``test-harness_selftest``
     - The harness and model against a behavioural stand-in of the block (no RTL), and seven broken port sequences that the model must report.
     - every broken sequence caught
   * - ``test-top_zero_bubble``
     - A taken loop resident in the micro-BTB, fetch never stalled, fast resolve.
     - 0.95 blocks per unstalled cycle
   * - ``test-top_override``
     - S3 overrides with younger blocks in flight.
     - 20 override flushes
   * - ``test-top_redirects``
     - Every redirect source, with predecode corrections forced into the cycle of each backend redirect.
     - 3 collisions, 1 replay
   * - ``test-top_latency_full``
     - Commits held until the FTQ holds 47 blocks, then a redirect to the youngest, and a second one.
     - 3 and 1 such redirects
   * - ``test-top_ras_calls``
     - A caller that calls a leaf 40 times. No return is mispredicted more than twice at one address.
     - 
   * - ``test-top_ras_recursion``
     - Recursion 32 and 40 deep with wrong-path calls and returns.
     - 100 wrong-path blocks
   * - ``test-top_history``
     - Redirects at 20% of correct instructions, fetch stalled 30% of cycles.
     - 200 such redirects
   * - ``test-top_straddle``
     - 4-byte branches and jumps at the last halfword of a window.
     - 20 straddling blocks
   * - ``test-top_reset``
     - Three resets in mid-traffic with every port active in the first cycle after reset.
     - 3 resets, 4 first cycles
   * - ``test-top_value_stride``
     - Stride loads with several instances in flight across redirects, and values that cross between narrow and wide.
     - 1,000 used, 1 flush request
   * - ``test-top_value_dr7``
     - Replays delayed so that the load commits first, in the middle and at the end of its block.
     - 1 of each ordering
   * - ``test-top_value_tracker_full``
     - Writebacks delayed by 40 to 90 cycles.
     - 64 predictions outstanding
   * - ``test-top_value_squash``
     - A writeback sent in the cycle of the redirect that squashes its load.
     - 5 such writebacks
   * - ``test-top_apb``
     - ID, CTRL reset value, read back, byte strobe, PSLVERR on an unmapped address and on a write to ID.
     - 9 accesses
   * - ``test-top_ignored``
     - Backend and predecode redirects for indexes that are not in flight.
     - 20 sent
   * - ``test-top_predictors_off``
     - Every predictor disabled, so every block is next-line.
     - 
   * - ``test-top_workloads``
     - Every trace in ``build/traces``, once with gating on and once off.
     - 

Synthetic programs come from the generator in ``dv/model/sbp_trace.cc`` (loop, calls, recursion, jumptable, stride, straddle, mixed). The workload traces come from ``make traces``.

Measurements
------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Limit
     - Measured by
   * - Committed fetch blocks per unstalled cycle on a micro-BTB-resident loop
     - at least 0.95
     - ``test-top_zero_bubble``
   * - Cycles from a backend redirect to the corrected block on the fetch port
     - at most 2
     - every test
   * - ``SRAM_RD_TOTAL`` per 1,000 committed instructions, gating on over off
     - at most 50%
     - ``test-top_workloads``
   * - Conditional mispredictions per 1,000 instructions, rise with gating on
     - at most 1%
     - ``test-top_workloads``
   * - Correct used value predictions
     - at least 99.5%
     - ``test-top_workloads``
   * - Value coverage (used per committed load) and dropped updates per 1,000 blocks
     - reported per program
     - ``test-top_workloads``

The rise in conditional mispredictions is relative to the ungated run. A blocks-per-cycle window starts after 4,000 cycles and counts a cycle as unstalled when ``fetch_ready_i`` is high and fewer than 47 blocks are in flight.

Known issues
------------

The results below come from runs of the targets above on the committed design, with ``+keep_going``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - every RTL test
     - The design's own assertion ``S3BlockAligned_A`` in ``sbp_vp`` fires from the first cycles, so every RTL test fails.
   * - ``test-top_zero_bubble``
     - 0.21 blocks per unstalled cycle. The loop branch is mispredicted in every iteration, so the loop never becomes resident.
   * - ``test-top_history``, ``test-top_ignored``, ``test-top_override``, ``test-top_redirects``
     - Blocks are transferred with an end offset before their start offset and a taken CFI before the start.
   * - ``test-top_value_stride``, ``test-top_value_dr7``, ``test-top_value_squash``, ``test-top_redirects``
     - Mismatching writebacks raise no value flush request, and ``test-top_value_squash`` sees requests after matching writebacks.
   * - ``test-top_reset``
     - A redirect in the first cycle after reset, to the block then on the fetch port, is ignored, and the run hangs.
   * - ``test-top_straddle``
     - No straddling block is ever predicted.
   * - ``test-top_ras_calls``
     - Not yet run on the split test. The combined run mispredicted one return 160 times, which includes the deliberate loss of the oldest returns in 40-deep recursion.
   * - ``test-top_latency_full``
     - The harness did not reach a full FTQ before the watchdog fired, so the DR-8 case is not yet covered.
   * - ``test-top_value_tracker_full``
     - At most 47 predictions were outstanding, so a full tracker was not reached, and mismatching writebacks raised no request.
   * - ``test-top_workloads``
     - Not yet run on the design, so the gating, misprediction-rise and value-accuracy figures are not measured.
